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
    // Only first and the shift bit of this stage are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  fft_select_t               in_select,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bmj_pkg::cpx_t [LANES-1:0] in_data,
    output fft_tag_t                  out_tag,
    output fft_select_t               out_select,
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
  logic [PHASE_BITS-1:0] stage_count_q;
  logic [PHASE_BITS-1:0] stage_count_s0;
  logic [PHASE_BITS-1:0] stage_phase_q;
  logic [PHASE_BITS-1:0] stage_phase_s0;
  logic                  stage_pair_s0;

  assign stage_count_s0 = in_tag.first ? '0 : stage_count_q;
  assign stage_phase_s0 = in_select.first ? '0 : stage_phase_q;
  assign stage_pair_s0  = stage_phase_s0[LOG2_DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_count_q <= '0;
    end else begin
      stage_count_q <= stage_count_s0 + PHASE_BITS'(1);
    end
  end

  // The lanes read a copy of the count without reset, because a clear pin at
  // the head of the pair and rotate selects would start a full-period path.
  // The copy leads the count by one in reset and matches it from the first
  // clock edge after, so only a word that entered in reset sees the lead.
  always_ff @(posedge clk) begin
    stage_phase_q <= stage_count_s0 + PHASE_BITS'(1);
  end

  // ----------------------------------------------------------------------------
  // Butterflies against the line head
  // ----------------------------------------------------------------------------
  bmj_pkg::cpx_t [DELAY-1:0][             LANES-1:0] line_data_q;
  logic          [DELAY-1:0]                         line_first_q;
  logic          [DELAY-1:0][bmj_pkg::LOG2N_MAX-1:0] line_shift_q;
  logic          [DELAY-1:0]                         line_ovf_q;
  bmj_pkg::cpx_t [LANES-1:0]                         line_out_data_s0;
  bmj_pkg::cpx_t [LANES-1:0]                         line_push_data_s0;
  logic          [LANES-1:0]                         line_lane_sat_s0;
  fft_tag_t                                          line_out_tag_s0;
  fft_tag_t                                          line_push_tag_s0;
  logic                                              line_word_sat_s0;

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
                         in_select.shift[STAGE]);
      line_out_data_s0[lane] = stage_pair_s0 ? result.sum : line_data_q[DELAY-1][lane];
      line_push_data_s0[lane] = stage_pair_s0 ? result.diff : in_data[lane];
      line_lane_sat_s0[lane] = result.saturated;
    end
  end

  assign line_word_sat_s0 = stage_pair_s0 & (|line_lane_sat_s0);

  always_comb begin
    line_out_tag_s0.first = line_first_q[DELAY-1];
    line_out_tag_s0.ovf   = line_ovf_q[DELAY-1];
    line_out_tag_s0.shift = line_shift_q[DELAY-1];
    line_push_tag_s0      = in_tag;
    if (stage_pair_s0) begin
      line_out_tag_s0.ovf  = line_ovf_q[DELAY-1] | in_tag.ovf | line_word_sat_s0;
      line_push_tag_s0.ovf = line_ovf_q[DELAY-1] | in_tag.ovf | line_word_sat_s0;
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

  // Only the first marks are reset
  logic line_out_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_out_first_q <= 1'b0;
      line_first_q     <= '0;
    end else begin
      line_out_first_q <= line_out_tag_s0.first;
      line_first_q[0]  <= line_push_tag_s0.first;
      for (int slot = 1; slot < DELAY; slot++) begin
        line_first_q[slot] <= line_first_q[slot-1];
      end
    end
  end

  // The schedule has no reset. It moves with the words, and every word that
  // enters after a reset carries the reset schedule or one sampled with a
  // first mark, so only a word that entered before the reset ended can hold
  // a stale one.
  always_ff @(posedge clk) begin
    line_shift_q[0] <= line_push_tag_s0.shift;
    for (int slot = 1; slot < DELAY; slot++) begin
      line_shift_q[slot] <= line_shift_q[slot-1];
    end
  end

  // Saturation marks have no reset, because they head the OR across the
  // lanes, and they are kept apart from the reset marks. Only words that
  // entered before a reset ended can carry a stale mark, and no block flag
  // takes those in.
  (* keep *) logic line_out_ovf_q;

  always_ff @(posedge clk) begin
    line_out_ovf_q <= line_out_tag_s0.ovf;
    line_ovf_q[0]  <= line_push_tag_s0.ovf;
    for (int slot = 1; slot < DELAY; slot++) begin
      line_ovf_q[slot] <= line_ovf_q[slot-1];
    end
  end

  // The first mark of the copy loads from the reset line head, so it is clear
  // from the first clock of a reset. It is kept, or synthesis joins it with
  // the reset mark. The next stage takes its schedule from the copy.
  (* keep *) fft_select_t line_select_q;

  always_ff @(posedge clk) begin
    line_select_q.first <= line_out_tag_s0.first;
    line_select_q.shift <= line_out_tag_s0.shift;
  end

  assign out_select = line_select_q;

  always_comb begin
    out_tag.first = line_out_first_q;
    out_tag.ovf   = line_out_ovf_q;
    out_tag.shift = line_select_q.shift;
  end

endmodule
