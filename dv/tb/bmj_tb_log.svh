// ============================================================================
// bmj_tb_log.svh
// Error counting and messages of the testbench
// ============================================================================

localparam int CLK_PERIOD_PS = 3000;
localparam int FIRST_EDGE_PS = 1500;

int unsigned error_count;
int unsigned error_print_limit = 50;

function automatic longint edge_now();
  return (longint'($time) - longint'(FIRST_EDGE_PS)) / longint'(CLK_PERIOD_PS);
endfunction

function automatic void tb_error(string message);
  error_count++;
  if (error_count <= error_print_limit) $display("[%0d] ERROR %s", edge_now(), message);
  if (error_count == error_print_limit)
    $display("[%0d] further errors are counted, not printed", edge_now());
endfunction

function automatic void tb_info(string message);
  $display("[%0d] %s", edge_now(), message);
endfunction

typedef enum int {
  EXP_OK,
  EXP_ERR,
  EXP_ANY
} expect_e;
