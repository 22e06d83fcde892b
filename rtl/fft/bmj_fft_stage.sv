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
    // Only the shift bit of this stage is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  fft_select_t               in_select,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bmj_pkg::cpx_t [LANES-1:0] in_data,
    output fft_tag_t                  out_tag,
    output fft_select_t               out_select,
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
        result =
            butterfly(in_data[lane], in_data[lane+SPAN], rotate, INVERSE, in_select.shift[STAGE]);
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

  // Only the first mark is reset
  logic stage_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_first_q <= 1'b0;
    end else begin
      stage_first_q <= stage_out_tag_s0.first;
    end
  end

  // The saturation mark has no reset, because it heads the OR across the next
  // lanes, and it is kept apart from the reset mark. Only words that entered
  // before a reset ended can carry a stale mark, and no block flag takes those
  // in.
  (* keep *) logic stage_ovf_q;

  always_ff @(posedge clk) begin
    stage_ovf_q <= stage_out_tag_s0.ovf;
  end

  // The first mark of the copy loads from the reset tag, so it is clear from
  // the first clock of a reset. It is kept, or synthesis joins it with the
  // reset mark. The next stage takes its schedule from the copy.
  (* keep *) fft_select_t stage_select_q;

  always_ff @(posedge clk) begin
    stage_select_q.first <= stage_out_tag_s0.first;
    stage_select_q.shift <= stage_out_tag_s0.shift;
  end

  assign out_select = stage_select_q;

  always_comb begin
    out_tag.first = stage_first_q;
    out_tag.ovf   = stage_ovf_q;
    out_tag.shift = stage_select_q.shift;
  end

endmodule
