// ============================================================================
// bmj_est_cost.sv
// Trial cost, power variance at the better sample phase
// ============================================================================

module bmj_est_cost
  import bmj_pkg::*;
  import bmj_est_pkg::*;
#(
    parameter int POINTS       = 1024,
    parameter int ENGINE_LANES = EST_LANES
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_clear,
    input  row_tag_t                       in_tag,
    input  cpx_t        [ENGINE_LANES-1:0] in_data,
    output logic                           out_trial_valid,
    output logic signed [      DISP_W-1:0] out_trial_disp,
    output logic        [      COST_W-1:0] out_trial_cost,
    output logic                           out_pass_done,
    output logic                           out_pass_done_copy,
    output logic                           out_pass_fine,
    output logic signed [      DISP_W-1:0] out_min_disp,
    output logic        [      COST_W-1:0] out_min_cost
);

  localparam int LOG2N = log2_of(POINTS);
  localparam int CLOCKS = engine_clocks(POINTS, ENGINE_LANES);
  localparam int MID_FIRST = CLOCKS / 4;
  localparam int MID_CLOCKS = CLOCKS / 2;
  localparam int HOLD_ADDR_W = (MID_CLOCKS > 1) ? $clog2(MID_CLOCKS) : 1;
  localparam int SQUARE_W = 2 * OUT_W - 1;
  localparam int GROUP_SAMPLES = ENGINE_LANES / 8;  // samples of one parity per tree group
  localparam int TREE_P_W = P_W + $clog2(GROUP_SAMPLES);
  localparam int SAVE_PAIRS = ENGINE_LANES / 4;  // carry-save pairs of one parity
  localparam int SAVE_LEVELS = $clog2(SAVE_PAIRS);
  localparam int WORD_P_W = TREE_P_W + 2;
  localparam int WORD_P_SQ_W = P_SQ_W + $clog2(ENGINE_LANES / 2);
  localparam int SPLIT = (SUM_P_W + 1) / 2;
  localparam int COUNT_SHIFT = LOG2N - 2;
  localparam logic signed [SAMPLE_W:0] OUT_LIMIT = (SAMPLE_W + 1)'((1 << (OUT_W - 1)) - 1);

  typedef logic [ENGINE_LANES-1:0][POWER_W-1:0] power_word_t;
  typedef logic [WORD_P_SQ_W-1:0] square_sum_t;

  // Three words to two of the same sum, carry word first
  function automatic logic [1:0][WORD_P_SQ_W-1:0] compress(square_sum_t a, square_sum_t b,
                                                           square_sum_t c);
    return {(a & b | a & c | b & c) << 1, a ^ b ^ c};
  endfunction

  // Inverse FFT output to OUT_W bits, rounded half up and saturated
  function automatic logic signed [OUT_W-1:0] shorten(logic signed [SAMPLE_W-1:0] value);
    logic signed [SAMPLE_W:0] rounded;
    rounded = ((SAMPLE_W + 1)'(value) + (SAMPLE_W + 1)'(1 << (OUT_SHIFT - 1))) >>> OUT_SHIFT;
    if (rounded > OUT_LIMIT) begin
      return OUT_W'(OUT_LIMIT);
    end else if (rounded < -OUT_LIMIT) begin
      return -OUT_W'(OUT_LIMIT);
    end
    return rounded[OUT_W-1:0];
  endfunction

  // --------------------------------------------------------------------------
  // Tag pipeline
  // --------------------------------------------------------------------------
  localparam int TAG_STAGES = 6;

  // Each stage reads only the tag fields it needs, and the valid of each
  // stage is in valid_q
  /* verilator lint_off UNUSEDSIGNAL */
  row_tag_t [TAG_STAGES:1] tag_q;
  row_tag_t                tag_s7;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [TAG_STAGES:1] valid_q;
  logic     [TAG_STAGES:1] mid_q;
  logic                    mid_s7;
  logic                    in_mid;

  assign in_mid = (int'(in_tag.clock) >= MID_FIRST) &&
      (int'(in_tag.clock) < MID_FIRST + MID_CLOCKS);

  // Only the valid of a tag is reset. Every other field is read under it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[TAG_STAGES-1:1], in_tag.valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_q <= {tag_q[TAG_STAGES-1:1], in_tag};
    mid_q <= {mid_q[TAG_STAGES-1:1], in_mid};
  end

  // Stage 7 feeds the wide adders of the trial sums and has no reset, so that
  // no clear arc starts them. Its valid reloads from the cleared valid of
  // stage 6, and so is low from the first edge in reset.
  always_ff @(posedge clk) begin
    tag_s7       <= tag_q[TAG_STAGES];
    tag_s7.valid <= valid_q[TAG_STAGES];
    mid_s7       <= mid_q[TAG_STAGES];
  end

  // --------------------------------------------------------------------------
  // Sample power per polarization
  // --------------------------------------------------------------------------
  logic        [ENGINE_LANES-1:0][   OUT_W-1:0] short_re_s1;
  logic        [ENGINE_LANES-1:0][   OUT_W-1:0] short_im_s1;
  logic        [ENGINE_LANES-1:0][SQUARE_W-1:0] square_re_s2;
  logic        [ENGINE_LANES-1:0][SQUARE_W-1:0] square_im_s2;
  power_word_t                                  power_s3;

  always_ff @(posedge clk) begin
    for (int l = 0; l < ENGINE_LANES; l++) begin
      short_re_s1[l]  <= shorten(in_data[l].re);
      short_im_s1[l]  <= shorten(in_data[l].im);
      square_re_s2[l] <= SQUARE_W'($signed(short_re_s1[l]) * $signed(short_re_s1[l]));
      square_im_s2[l] <= SQUARE_W'($signed(short_im_s1[l]) * $signed(short_im_s1[l]));
      power_s3[l]     <= POWER_W'(square_re_s2[l]) + POWER_W'(square_im_s2[l]);
    end
  end

  // --------------------------------------------------------------------------
  // X power held for its Y block
  // --------------------------------------------------------------------------
  // X writes in stage 3 and Y reads in stage 1. The middle clocks of an X
  // block and of the next Y block are CLOCKS/2 apart, more than the two
  // stages between, so the two never meet on the single port.
  logic                          hold_write_s3;
  logic                          hold_read_s1;
  logic        [HOLD_ADDR_W-1:0] hold_address;
  power_word_t                   hold_read_data;
  power_word_t                   hold_word_s3;

  // The RAM enables are registered without reset from the stage before, so
  // that no clear arc reaches the RAM pins. They are low from the first edge
  // in reset, as the cleared valid marks are.
  always_ff @(posedge clk) begin
    hold_write_s3 <= valid_q[2] && !tag_q[2].pol && mid_q[2];
    hold_read_s1  <= in_tag.valid && in_tag.pol && in_mid;
  end

  assign hold_address = hold_write_s3 ? HOLD_ADDR_W'(int'(tag_q[3].clock) - MID_FIRST) :
      HOLD_ADDR_W'(int'(tag_q[1].clock) - MID_FIRST);

  bmj_ram_sp #(
      .DEPTH(1 << HOLD_ADDR_W),
      .WIDTH($bits(power_word_t))
  ) u_hold (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_enable    (hold_write_s3 || hold_read_s1),
      .in_write     (hold_write_s3),
      .in_address   (hold_address),
      .in_write_data(power_s3),
      .out_read_data(hold_read_data)
  );

  // The read word is registered because the RAM's output select has a reset,
  // and its clear arc would otherwise start the sum below.
  always_ff @(posedge clk) begin
    hold_word_s3 <= hold_read_data;
  end

  // --------------------------------------------------------------------------
  // p = |x|^2 + |y|^2, its square, parity sums
  // --------------------------------------------------------------------------
  logic [ENGINE_LANES-1:0][P_W-1:0] p_s4;
  logic [ENGINE_LANES-1:0][P_W-1:0] p_s5;
  logic [ENGINE_LANES-1:0][P_SQ_W-1:0] p_sq_s5;
  logic [1:0][3:0][TREE_P_W-1:0] tree_p_s6;
  square_sum_t [1:0] save_sum_s6;
  square_sum_t [1:0] save_carry_s6;
  logic [1:0][WORD_P_W-1:0] word_p_s7;
  logic [1:0][WORD_P_SQ_W-1:0] word_p_sq_s7;
  logic [1:0][3:0][TREE_P_W-1:0] group_p_s5;
  square_sum_t [1:0] save_sum_s5;
  square_sum_t [1:0] save_carry_s5;

  // Lane 2i holds an even sample, because blocks start on even samples.
  // Each parity sums in four groups of consecutive samples.
  always_comb begin
    for (int parity = 0; parity < 2; parity++) begin
      for (int g = 0; g < 4; g++) begin
        group_p_s5[parity][g] = '0;
        for (int i = g * GROUP_SAMPLES; i < (g + 1) * GROUP_SAMPLES; i++) begin
          group_p_s5[parity][g] = group_p_s5[parity][g] + TREE_P_W'(p_s5[2*i+parity]);
        end
      end
    end
  end

  // The squares of each parity reduce to one carry-save pair without a carry
  // chain, so that only stage 7 propagates carries across the wide sum. Pairs
  // merge two at a time, in place.
  always_comb begin
    square_sum_t [SAVE_PAIRS-1:0]                  part_sum;
    square_sum_t [SAVE_PAIRS-1:0]                  part_carry;
    logic        [           1:0][WORD_P_SQ_W-1:0] first;
    logic        [           1:0][WORD_P_SQ_W-1:0] second;
    for (int parity = 0; parity < 2; parity++) begin
      for (int k = 0; k < SAVE_PAIRS; k++) begin
        part_sum[k]   = WORD_P_SQ_W'(p_sq_s5[4*k+parity]);
        part_carry[k] = WORD_P_SQ_W'(p_sq_s5[4*k+2+parity]);
      end
      for (int level = 0; level < SAVE_LEVELS; level++) begin
        for (int k = 0; k < (SAVE_PAIRS >> (level + 1)); k++) begin
          first         = compress(part_sum[2*k], part_carry[2*k], part_sum[2*k+1]);
          second        = compress(first[0], first[1], part_carry[2*k+1]);
          part_sum[k]   = second[0];
          part_carry[k] = second[1];
        end
      end
      save_sum_s5[parity]   = part_sum[0];
      save_carry_s5[parity] = part_carry[0];
    end
  end

  // The square sums resolve their carry words in a carry-select adder
  logic [1:0][WORD_P_SQ_W-1:0] word_p_sq_s6;

  for (genvar parity = 0; parity < 2; parity++) begin : g_square_add
    bmj_est_select_add #(
        .WIDTH(WORD_P_SQ_W)
    ) u_square_add (
        .in_a   (save_sum_s6[parity]),
        .in_b   (save_carry_s6[parity]),
        .out_sum(word_p_sq_s6[parity])
    );
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < ENGINE_LANES; l++) begin
      p_s4[l]    <= P_W'(hold_word_s3[l]) + P_W'(power_s3[l]);
      p_s5[l]    <= p_s4[l];
      p_sq_s5[l] <= p_s4[l] * p_s4[l];
    end

    tree_p_s6     <= group_p_s5;
    save_sum_s6   <= save_sum_s5;
    save_carry_s6 <= save_carry_s5;
    for (int parity = 0; parity < 2; parity++) begin
      word_p_s7[parity] <= WORD_P_W'(tree_p_s6[parity][0]) + WORD_P_W'(tree_p_s6[parity][1])
          + WORD_P_W'(tree_p_s6[parity][2]) + WORD_P_W'(tree_p_s6[parity][3]);
      word_p_sq_s7[parity] <= word_p_sq_s6[parity];
    end
  end

  // --------------------------------------------------------------------------
  // Trial sums
  // --------------------------------------------------------------------------
  // Only the middle clocks of Y blocks count. The first row of a trial
  // reloads the sums, and its last row hands the totals on.
  logic                                     counted_s7;
  logic        [       1:0][   SUM_P_W-1:0] sum_p_q;
  logic        [       1:0][SUM_P_SQ_W-1:0] sum_p_sq_q;
  logic        [       1:0][   SUM_P_W-1:0] total_p_q;
  logic        [       1:0][SUM_P_SQ_W-1:0] total_p_sq_q;
  logic        [       1:0][   SUM_P_W-1:0] next_p;
  logic        [       1:0][SUM_P_SQ_W-1:0] next_p_sq;
  logic signed [DISP_W-1:0]                 total_disp_q;
  logic                                     total_fine_q;
  logic                                     total_pass_last_q;

  assign counted_s7 = tag_s7.valid && tag_s7.pol && mid_s7;

  always_comb begin
    for (int parity = 0; parity < 2; parity++) begin
      if (tag_s7.trial_first) begin
        next_p[parity]    = counted_s7 ? SUM_P_W'(word_p_s7[parity]) : '0;
        next_p_sq[parity] = counted_s7 ? SUM_P_SQ_W'(word_p_sq_s7[parity]) : '0;
      end else begin
        next_p[parity] = sum_p_q[parity] + (counted_s7 ? SUM_P_W'(word_p_s7[parity]) : '0);
        next_p_sq[parity] = sum_p_sq_q[parity] +
            (counted_s7 ? SUM_P_SQ_W'(word_p_sq_s7[parity]) : '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tag_s7.valid) begin
      sum_p_q    <= next_p;
      sum_p_sq_q <= next_p_sq;
    end
    if (tag_s7.valid && tag_s7.trial_last) begin
      total_p_q         <= next_p;
      total_p_sq_q      <= next_p_sq;
      total_disp_q      <= tag_s7.disp;
      total_fine_q      <= tag_s7.fine;
      total_pass_last_q <= tag_s7.pass_last;
    end
  end

  // --------------------------------------------------------------------------
  // Variance n * sum(p^2) - (sum p)^2, even then odd through one squarer
  // --------------------------------------------------------------------------
  // n is 4096 - N/4, so n * sum(p^2) is a shift and a subtraction.
  localparam int STEPS = 6;

  logic [STEPS-1:0] step_q;
  logic [SUM_P_W-1:0] square_in_q;
  logic [2*(SUM_P_W-SPLIT)-1:0] part_high_q;
  logic [2*SPLIT-1:0] part_low_q;
  logic [SUM_P_W:0] part_cross_q;
  logic [COST_W-1:0] square_q;
  logic [1:0][COST_W-1:0] scaled_sq_q;
  logic [1:0][COST_W-1:0] variance_q;
  logic [COST_W-1:0] trial_cost_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[STEPS-2:0], tag_s7.valid && tag_s7.trial_last};
    end
  end

  always_ff @(posedge clk) begin
    // Step 0: even operand, step 1: odd operand
    if (step_q[0]) begin
      square_in_q <= total_p_q[0];
    end else if (step_q[1]) begin
      square_in_q <= total_p_q[1];
    end
    for (int parity = 0; parity < 2; parity++) begin
      if (step_q[0]) begin
        scaled_sq_q[parity] <= (COST_W'(total_p_sq_q[parity]) << 12) -
            (COST_W'(total_p_sq_q[parity]) << COUNT_SHIFT);
      end
    end

    // Partial products, then their sum
    part_high_q  <= square_in_q[SUM_P_W-1:SPLIT] * square_in_q[SUM_P_W-1:SPLIT];
    part_low_q   <= square_in_q[SPLIT-1:0] * square_in_q[SPLIT-1:0];
    part_cross_q <= (SUM_P_W + 1)'(square_in_q[SUM_P_W-1:SPLIT] * square_in_q[SPLIT-1:0]);
    square_q     <= COST_W'({part_high_q, part_low_q}) + (COST_W'(part_cross_q) << (SPLIT + 1));

    // Even variance at step 4, odd at step 5
    if (step_q[3]) begin
      variance_q[0] <= scaled_sq_q[0] - square_q;
    end
    if (step_q[4]) begin
      variance_q[1] <= scaled_sq_q[1] - square_q;
    end
    if (step_q[5]) begin
      trial_cost_q <= (variance_q[1] < variance_q[0]) ? variance_q[1] : variance_q[0];
    end
  end

  // --------------------------------------------------------------------------
  // Minimum over the pass
  // --------------------------------------------------------------------------
  logic                     trial_valid_q;
  logic                     pass_done_q;
  logic                     coarse_seen_q;
  logic                     fine_seen_q;
  logic signed [DISP_W-1:0] coarse_disp_q;
  logic        [COST_W-1:0] coarse_cost_q;
  logic signed [DISP_W-1:0] fine_disp_q;
  logic        [COST_W-1:0] fine_cost_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trial_valid_q <= 1'b0;
      pass_done_q   <= 1'b0;
    end else begin
      trial_valid_q <= step_q[STEPS-1];
      pass_done_q   <= trial_valid_q && total_pass_last_q;
    end
  end

  // Copy of the pass done mark without reset, for the engine's wide enables.
  // The trial valid is low in reset, so the two agree from the first edge in
  // reset or after it. The copy is kept, or synthesis merges it.
  (* keep *) logic pass_done_copy_q;

  always_ff @(posedge clk) begin
    pass_done_copy_q <= trial_valid_q && total_pass_last_q;
  end

  // The seen flags have no reset, because the clear at the start of a sweep
  // comes before its first trial
  always_ff @(posedge clk) begin
    if (in_clear) begin
      coarse_seen_q <= 1'b0;
      fine_seen_q   <= 1'b0;
    end else if (trial_valid_q) begin
      coarse_seen_q <= coarse_seen_q || !total_fine_q;
      fine_seen_q   <= fine_seen_q || total_fine_q;
    end
  end

  // A tie keeps the earlier, more negative trial
  always_ff @(posedge clk) begin
    if (trial_valid_q && !total_fine_q && (!coarse_seen_q || trial_cost_q < coarse_cost_q)) begin
      coarse_cost_q <= trial_cost_q;
      coarse_disp_q <= total_disp_q;
    end
    if (trial_valid_q && total_fine_q && (!fine_seen_q || trial_cost_q < fine_cost_q)) begin
      fine_cost_q <= trial_cost_q;
      fine_disp_q <= total_disp_q;
    end
  end

  assign out_trial_valid = trial_valid_q;
  assign out_trial_disp  = total_disp_q;
  assign out_trial_cost  = trial_cost_q;
  assign out_pass_done   = pass_done_q;
  assign out_pass_done_copy = pass_done_copy_q;
  assign out_pass_fine   = total_fine_q;
  assign out_min_disp    = total_fine_q ? fine_disp_q : coarse_disp_q;
  assign out_min_cost    = total_fine_q ? fine_cost_q : coarse_cost_q;

endmodule
