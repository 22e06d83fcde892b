// ============================================================================
// bmj_ram_sp_observe.sv
// RAM wrapper with its hold's read-valid flag on a port
// ============================================================================

// Synthesized in place of bmj_ram_sp for the netlist run of the RAM
// testbench, which reads the flag inside the wrapper.

module bmj_ram_sp_observe #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 256,
    parameter bit HOLD  = 1'b1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_enable,
    input  logic                     in_write,
    input  logic [$clog2(DEPTH)-1:0] in_address,
    input  logic [        WIDTH-1:0] in_write_data,
    output logic [        WIDTH-1:0] out_read_data,
    output logic                     hold_read_valid
);

  // The wrapper's own choice between flops and macros
  localparam int FLOP_BITS = 4096;
  localparam bit USE_MACROS = (DEPTH * WIDTH) > FLOP_BITS;

  bmj_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .HOLD (HOLD)
  ) u_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_enable    (in_enable),
      .in_write     (in_write),
      .in_address   (in_address),
      .in_write_data(in_write_data),
      .out_read_data(out_read_data)
  );

  if (USE_MACROS && HOLD) begin : g_hold
    assign hold_read_valid = u_ram.g_macros.u_out.g_hold.read_valid_s1;
  end else begin : g_no_hold
    assign hold_read_valid = 1'b0;
  end

endmodule
