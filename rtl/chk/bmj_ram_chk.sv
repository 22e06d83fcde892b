// ============================================================================
// bmj_ram_chk.sv
// Assertions of the one-read one-write RAM wrapper
// ============================================================================

module bmj_ram_chk #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    parameter bit HOLD  = 1'b1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     in_write_enable,
    input logic [$clog2(DEPTH)-1:0] in_write_address,
    input logic                     in_read_enable,
    input logic [$clog2(DEPTH)-1:0] in_read_address,
    input logic [        WIDTH-1:0] out_read_data
);

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // The register file gives no defined data for a read of the row written at
  // the same edge, so the design must never make one.
  a_same_row :
  assert property (@(posedge clk) in_write_enable && in_read_enable |->
                   in_write_address != in_read_address)
  else $error("bmj_ram_chk: read and write of row %0d in one clock", in_read_address);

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

  // Without the hold only the word after a read is defined
  if (HOLD) begin : g_hold
    a_read_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        !in_read_enable && read_data_known |=> read_data_held)
    else $error("bmj_ram_chk: read data changed without a read");
  end

endmodule

bind bmj_ram_1r1w bmj_ram_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .HOLD (HOLD)
) u_ram_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_write_enable (in_write_enable),
    .in_write_address(in_write_address),
    .in_read_enable  (in_read_enable),
    .in_read_address (in_read_address),
    .out_read_data   (out_read_data)
);
