// ============================================================================
// bmj_fft_commutator.sv
// Radix-2 FFT stage with a delay commutator
// ============================================================================

// Pairs words DELAY clocks apart in every lane. While the first half of a
// group arrives, the line takes the input and the output drains the previous
// group's differences. During the second half the sums leave and the
// differences enter the line, so positions leave in the order they came.
module bmj_fft_commutator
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
  localparam int DELAY = SPAN / LANES;
  localparam int LOG2_DELAY = log2_int(DELAY);
  localparam int LOG2_LANES = log2_int(LANES);
  localparam int CLOCKS = POINTS / LANES;
  localparam int PHASE_BITS = log2_int(CLOCKS);
  localparam bit ROTATES = stage_rotates(STAGE, INVERSE);
  localparam int ROT_PHASE = (LOG2_DELAY > 0) ? LOG2_DELAY - 1 : 0;

  // ----------------------------------------------------------------------------
  // Block phase
  // ----------------------------------------------------------------------------
  logic [PHASE_BITS-1:0] stage_phase_q;
  logic [PHASE_BITS-1:0] stage_phase_s0;
  logic                  stage_pair_s0;

  assign stage_phase_s0 = in_tag.first ? '0 : stage_phase_q;
  assign stage_pair_s0  = stage_phase_s0[LOG2_DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_phase_q <= '0;
    end else begin
      stage_phase_q <= stage_phase_s0 + PHASE_BITS'(1);
    end
  end

  // ----------------------------------------------------------------------------
  // Butterflies against the line head
  // ----------------------------------------------------------------------------
  bmj_pkg::cpx_t [DELAY-1:0][LANES-1:0] line_data_q;
  fft_tag_t      [DELAY-1:0]            line_tag_q;
  bmj_pkg::cpx_t [LANES-1:0]            line_out_data_s0;
  bmj_pkg::cpx_t [LANES-1:0]            line_push_data_s0;
  logic          [LANES-1:0]            line_lane_sat_s0;
  fft_tag_t                             line_out_tag_s0;
  fft_tag_t                             line_push_tag_s0;
  logic                                 line_word_sat_s0;

  always_comb begin
    bfly_t result;
    logic  rotate;
    result = '0;
    rotate = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (DELAY == 1) begin
        rotate = ROTATES && (((lane >> (LOG2_LANES - 1)) & 1) == 1);
      end else begin
        rotate = ROTATES && stage_phase_s0[ROT_PHASE];
      end
      result = butterfly(line_data_q[DELAY-1][lane], in_data[lane], rotate, INVERSE,
                         in_tag.shift[STAGE]);
      line_out_data_s0[lane] = stage_pair_s0 ? result.sum : line_data_q[DELAY-1][lane];
      line_push_data_s0[lane] = stage_pair_s0 ? result.diff : in_data[lane];
      line_lane_sat_s0[lane] = result.saturated;
    end
  end

  assign line_word_sat_s0 = stage_pair_s0 & (|line_lane_sat_s0);

  always_comb begin
    line_out_tag_s0  = line_tag_q[DELAY-1];
    line_push_tag_s0 = in_tag;
    if (stage_pair_s0) begin
      line_out_tag_s0.ovf  = line_tag_q[DELAY-1].ovf | in_tag.ovf | line_word_sat_s0;
      line_push_tag_s0.ovf = line_tag_q[DELAY-1].ovf | in_tag.ovf | line_word_sat_s0;
    end
  end

  // ----------------------------------------------------------------------------
  // Delay line and output register
  // ----------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    out_data       <= line_out_data_s0;
    line_data_q[0] <= line_push_data_s0;
    for (int slot = 1; slot < DELAY; slot++) begin
      line_data_q[slot] <= line_data_q[slot-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_tag    <= '0;
      line_tag_q <= '0;
    end else begin
      out_tag       <= line_out_tag_s0;
      line_tag_q[0] <= line_push_tag_s0;
      for (int slot = 1; slot < DELAY; slot++) begin
        line_tag_q[slot] <= line_tag_q[slot-1];
      end
    end
  end

endmodule
