// ============================================================================
// bmj_ram_sp.sv
// Single-port RAM wrapper with behavioural model
// ============================================================================

// Arrays over 4,096 bits map to ASAP7 fakeram macros in synthesis, tiled in
// depth and width: 64 x 4096 capture RAM to 16 fakeram7_64x256, the spectrum
// RAM (960 or 1,008 x 1024) to 4 x 4 fakeram7_256x256, and the 16 x 768 hold
// RAM of the large build to 3 fakeram7_64x256. Smaller arrays stay flops.
// Read data is registered and holds until the next read.

module bmj_ram_sp #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 256
) (
    input  logic                     clk,
    input  logic                     in_enable,
    input  logic                     in_write,
    input  logic [$clog2(DEPTH)-1:0] in_address,
    input  logic [        WIDTH-1:0] in_write_data,
    output logic [        WIDTH-1:0] out_read_data
);

  // --------------------------------------------------------------------------
  // Behavioural model
  // --------------------------------------------------------------------------
  logic [WIDTH-1:0] memory_q[DEPTH];

  always_ff @(posedge clk) begin
    if (in_enable) begin
      if (in_write) begin
        memory_q[in_address] <= in_write_data;
      end else begin
        out_read_data <= memory_q[in_address];
      end
    end
  end

endmodule
