// ============================================================================
// bmj_ram_sp_chk.sv
// Assertions of the single-port RAM wrapper
// ============================================================================

module bmj_ram_sp_chk #(
    parameter int WIDTH = 256,
    parameter bit HOLD  = 1'b1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_enable,
    input logic             in_write,
    input logic [WIDTH-1:0] out_read_data
);

  // --------------------------------------------------------------------------
  // Output one clock back
  // --------------------------------------------------------------------------
  logic [WIDTH-1:0] read_data_q;
  logic             read_data_known;
  logic             read_data_held;

  always_ff @(posedge clk) begin
    read_data_q <= out_read_data;
  end

  assign read_data_known = !$isunknown(out_read_data);
  assign read_data_held  = (out_read_data == read_data_q);

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // Without the hold only the word after a read is defined
  if (HOLD) begin : g_hold
    a_read_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(in_enable && !in_write) && read_data_known |=> read_data_held)
    else $error("bmj_ram_sp_chk: read data changed without a read");
  end

endmodule

bind bmj_ram_sp bmj_ram_sp_chk #(
    .WIDTH(WIDTH),
    .HOLD (HOLD)
) u_ram_sp_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_enable    (in_enable),
    .in_write     (in_write),
    .out_read_data(out_read_data)
);
