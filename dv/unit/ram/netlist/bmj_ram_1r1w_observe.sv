// ============================================================================
// bmj_ram_1r1w_observe.sv
// RAM wrapper with its hold's read-valid flag on a port
// ============================================================================

// Synthesized in place of bmj_ram_1r1w for the netlist run of the RAM
// testbench, which reads the flag inside the wrapper.

module bmj_ram_1r1w_observe #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    parameter bit HOLD  = 1'b1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_write_enable,
    input  logic [$clog2(DEPTH)-1:0] in_write_address,
    input  logic [        WIDTH-1:0] in_write_data,
    input  logic                     in_read_enable,
    input  logic [$clog2(DEPTH)-1:0] in_read_address,
    output logic [        WIDTH-1:0] out_read_data,
    output logic                     hold_read_valid
);

  // The wrapper's own choice between flops and macros
  localparam int FLOP_BITS = 4096;
  localparam bit USE_MACROS = (DEPTH * WIDTH) > FLOP_BITS;

  bmj_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .HOLD (HOLD)
  ) u_ram (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_write_enable (in_write_enable),
      .in_write_address(in_write_address),
      .in_write_data   (in_write_data),
      .in_read_enable  (in_read_enable),
      .in_read_address (in_read_address),
      .out_read_data   (out_read_data)
  );

  if (USE_MACROS && HOLD) begin : g_hold
    assign hold_read_valid = u_ram.g_macros.u_out.g_hold.read_valid_s1;
  end else begin : g_no_hold
    assign hold_read_valid = 1'b0;
  end

endmodule
