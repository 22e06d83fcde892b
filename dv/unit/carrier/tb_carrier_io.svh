// ============================================================================
// tb_carrier_io.svh
// Vector file reading shared by the carrier testbenches
// ============================================================================

// One input line per clock: configuration word, sideband, X, Y, phase of
// both polarizations (Y first) and the pilot description of both (Y first).
// The configuration word is foe_ring_select [33], foe_en [32],
// foe_avg_log2 [31:28], bps_half_window [27:24], bps_slip_threshold [23:16],
// fec_scale [15:0].
// Outputs are written before each clock's inputs are applied, so output
// line m holds the state after clock edge m - 1 and a unit of latency L
// returns input line k on output line k + L.

int                        in_fd;
int                        out_fd;
int                        line_count;
logic        [33:0]          cfg_word;
side_t                       side_word;
cpx_t        [SYMS-1:0]      x_word;
cpx_t        [SYMS-1:0]      y_word;
theta_t      [1:0][SYMS-1:0] phase_word;
pilot_info_t [1:0]           info_word;
string                     in_name;
string                     out_name;

task automatic open_files();
  if (!$value$plusargs("in=%s", in_name) || !$value$plusargs("out=%s", out_name)) begin
    $fatal(1, "testbench needs +in=FILE and +out=FILE");
  end
  in_fd = $fopen(in_name, "r");
  if (in_fd == 0) begin
    $fatal(1, "cannot open %s", in_name);
  end
  out_fd = $fopen(out_name, "w");
  if (out_fd == 0) begin
    $fatal(1, "cannot open %s", out_name);
  end
  line_count = 0;
endtask

function automatic void apply_cfg(logic [33:0] word);
  cfg                    = '0;
  cfg.foe_ring_select    = word[33];
  cfg.foe_en             = word[32];
  cfg.foe_avg_log2       = word[31:28];
  cfg.bps_half_window    = word[27:24];
  cfg.bps_slip_threshold = word[23:16];
  cfg.fec_scale          = word[15:0];
endfunction

task automatic reset_dut();
  rst_n   = 1'b0;
  in_x    = '0;
  in_y    = '0;
  in_side = SIDE_IDLE;
  phase_word = '0;
  info_word = '0;
  apply_cfg(34'h0);
  repeat (10) @(negedge clk);
  rst_n = 1'b1;
endtask

function automatic bit read_line();
  int fields;
  fields = $fscanf(in_fd, "%h %h %h %h %h %h\n", cfg_word, side_word, x_word, y_word, phase_word,
                   info_word);
  if (fields == 6) begin
    line_count++;
    return 1'b1;
  end
  if (fields > 0) begin
    $fatal(1, "bad vector line %0d in %s", line_count + 1, in_name);
  end
  return 1'b0;
endfunction

task automatic drive_line();
  apply_cfg(cfg_word);
  in_side = side_word;
  in_x    = x_word;
  in_y    = y_word;
endtask

task automatic finish_run();
  $fclose(in_fd);
  $fclose(out_fd);
  $display("vectors %0d", line_count);
  $finish;
endtask
