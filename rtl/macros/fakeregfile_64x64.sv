// ============================================================================
// fakeregfile_64x64.sv
// Simulation model of the ASAP7 64x64 register file macro
// ============================================================================

// Simulation and lint only. Synthesis takes the macro's Liberty view.
module fakeregfile_64x64 (
    input  logic        wclk,
    input  logic        rclk,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic [ 5:0] waddr_in,
    input  logic [ 5:0] raddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  localparam int DEPTH = 64;
  localparam int WIDTH = 64;

  logic [WIDTH-1:0] memory_q[DEPTH];

  // Write port, a mask bit of one writes its data bit
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory_q[waddr_in] <= (wdata_in & wmask_in) | (memory_q[waddr_in] & ~wmask_in);
    end
  end

  // Read port. Read data after an idle clock, and a read of the row written at
  // the same edge, are not given by the Liberty view, so they are unknown here.
  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && (waddr_in == raddr_in))) begin
      rdata_out <= memory_q[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
