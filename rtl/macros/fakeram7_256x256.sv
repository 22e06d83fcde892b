// ============================================================================
// fakeram7_256x256.sv
// Simulation model of the ASAP7 256x256 single-port macro
// ============================================================================

// Simulation and lint only. Synthesis takes the macro's Liberty view.
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int DEPTH = 256;
  localparam int WIDTH = 256;

  logic [WIDTH-1:0] memory_q[DEPTH];

  // The Liberty view registers read data on the rising edge and says nothing
  // of it after a write or an idle clock, so the model makes it unknown there.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      memory_q[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= memory_q[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
