// ============================================================================
// bmj_fft_stage.sv
// Radix-2 FFT stage across lanes of one word
// ============================================================================

module bmj_fft_stage
  import bmj_fft_pkg::*;
#(
    parameter int POINTS  = 1024,
    parameter int LANES   = 256,
    parameter int STAGE   = 0,
    parameter bit INVERSE = 1'b0
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  fft_tag_t                  in_tag,
    input  bmj_pkg::cpx_t [LANES-1:0] in_data,
    output fft_tag_t                  out_tag,
    output bmj_pkg::cpx_t [LANES-1:0] out_data
);

  localparam int SPAN = stage_span(POINTS, STAGE, INVERSE);
  localparam int LOG2_SPAN = log2_int(SPAN);
  localparam bit ROTATES = stage_rotates(STAGE, INVERSE);
  localparam int ROT_BIT = (LOG2_SPAN > 0) ? LOG2_SPAN - 1 : 0;

  // ----------------------------------------------------------------------------
  // Butterflies
  // ----------------------------------------------------------------------------
  bmj_pkg::cpx_t [LANES-1:0] stage_out_data_s0;
  logic          [LANES-1:0] stage_lane_sat_s0;
  fft_tag_t                  stage_out_tag_s0;

  always_comb begin
    bfly_t result;
    logic  rotate;
    result            = '0;
    rotate            = 1'b0;
    stage_out_data_s0 = in_data;
    stage_lane_sat_s0 = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (((lane >> LOG2_SPAN) & 1) == 0) begin
        rotate = ROTATES && (((lane >> ROT_BIT) & 1) == 1);
        result = butterfly(in_data[lane], in_data[lane+SPAN], rotate, INVERSE, in_tag.shift[STAGE]);
        stage_out_data_s0[lane] = result.sum;
        stage_out_data_s0[lane+SPAN] = result.diff;
        stage_lane_sat_s0[lane] = result.saturated;
      end
    end
  end

  always_comb begin
    stage_out_tag_s0     = in_tag;
    stage_out_tag_s0.ovf = in_tag.ovf | (|stage_lane_sat_s0);
  end

  // ----------------------------------------------------------------------------
  // Stage registers
  // ----------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    out_data <= stage_out_data_s0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_tag <= '0;
    end else begin
      out_tag <= stage_out_tag_s0;
    end
  end

endmodule
