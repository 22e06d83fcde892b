// ============================================================================
// bmj_pilot_scan.sv
// Pilot scan of one polarization
// ============================================================================

module bmj_pilot_scan
  import bmj_pkg::*;
  import bmj_pilot_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  cpx_t [       SYMS-1:0] in_sym,
    input  logic                   in_valid,
    input  logic                   in_scan,
    input  logic                   in_dwell_first,
    input  logic                   in_dwell_last,
    input  logic                   in_scan_first,
    input  logic                   in_scan_last,
    input  logic [PILOT_IDX_W-1:0] in_position,
    input  logic [            1:0] in_spacing,
    input  logic [PILOT_IDX_W-1:0] in_slot,
    input  logic [PILOT_SEQ_W-1:0] in_seq_x,
    input  logic [PILOT_SEQ_W-1:0] in_seq_y,
    output logic                   out_done,
    output logic                   out_pass,
    output logic                   out_sequence_id,
    output logic [PILOT_IDX_W-1:0] out_shift,
    output logic [PILOT_IDX_W-1:0] out_position
);

  localparam int SPACING_MIN = 16;
  localparam int CAND_LANES = SYMS / SPACING_MIN;
  localparam int SEQS = 2;
  localparam int SHIFTS = PILOT_SEQ_LEN;
  localparam int CORR_INDEX_W = $clog2(PILOT_CORRELATORS);
  localparam int PRODUCT_W = 2 * SAMPLE_W;
  localparam int ROUND_SHIFT = 12;
  localparam int SAT_W = DIFF_PRODUCT_W - ROUND_SHIFT;

  localparam logic signed [DIFF_PRODUCT_W-1:0] ROUND_HALF = DIFF_PRODUCT_W'(1 << (ROUND_SHIFT - 1));
  localparam logic signed [SAT_W-1:0] DIFF_MAX = SAT_W'((1 << (DIFF_W - 1)) - 1);
  localparam logic signed [SAT_W-1:0] DIFF_MIN = -SAT_W'(1 << (DIFF_W - 1));

  // Quarter turns of conj(d), the factor of a correlator term
  typedef logic [1:0] turn_t;
  localparam turn_t TURN_ONE = 2'd0;
  localparam turn_t TURN_J = 2'd1;
  localparam turn_t TURN_MINUS_ONE = 2'd2;

  typedef struct packed {
    logic                   scan;
    logic                   dwell_first;
    logic                   dwell_last;
    logic                   scan_first;
    logic                   scan_last;
    logic [PILOT_IDX_W-1:0] position;
  } word_ctl_t;

  typedef struct packed {
    logic scan;
    logic dwell_first;
  } corr_ctl_t;

  typedef struct packed {
    logic                   scan_first;
    logic                   scan_last;
    logic [PILOT_IDX_W-1:0] position;
  } dwell_tag_t;

  typedef struct packed {
    logic signed [PRODUCT_W-1:0] rr;
    logic signed [PRODUCT_W-1:0] ii;
    logic signed [PRODUCT_W-1:0] ir;
    logic signed [PRODUCT_W-1:0] ri;
  } product_t;

  typedef struct packed {
    logic signed [DIFF_PRODUCT_W-1:0] re;
    logic signed [DIFF_PRODUCT_W-1:0] im;
  } diff_t;

  typedef struct packed {
    logic signed [TERM_W-1:0] re;
    logic signed [TERM_W-1:0] im;
    logic signed [TERM_W-1:0] neg_re;
    logic signed [TERM_W-1:0] neg_im;
  } lane_term_t;

  typedef struct packed {
    logic signed [WORD_TERM_W-1:0] re;
    logic signed [WORD_TERM_W-1:0] im;
  } word_sum_t;

  typedef struct packed {
    logic signed [CORR_W-1:0] re;
    logic signed [CORR_W-1:0] im;
  } corr_t;

  typedef logic [SEQS-1:0][SHIFTS-1:0][1:0] turns_t;

  // --------------------------------------------------------------------------
  // Word control pipeline, stages 2 to 5
  // --------------------------------------------------------------------------
  word_ctl_t word_ctl_s1;
  word_ctl_t word_ctl_s2;
  word_ctl_t word_ctl_s3;
  word_ctl_t word_ctl_s4;
  // The correlators read the first-word mark of stage 5 from their copy
  /* verilator lint_off UNUSEDSIGNAL */
  word_ctl_t word_ctl_s5;
  /* verilator lint_on UNUSEDSIGNAL */

  assign word_ctl_s1 = '{
          scan: in_scan,
          dwell_first: in_dwell_first,
          dwell_last: in_dwell_last,
          scan_first: in_scan_first,
          scan_last: in_scan_last,
          position: in_position
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_ctl_s2 <= '0;
      word_ctl_s3 <= '0;
      word_ctl_s4 <= '0;
      word_ctl_s5 <= '0;
    end else begin
      word_ctl_s2 <= word_ctl_s1;
      word_ctl_s3 <= word_ctl_s2;
      word_ctl_s4 <= word_ctl_s3;
      word_ctl_s5 <= word_ctl_s4;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: candidates, their references and the rotated sequences
  // --------------------------------------------------------------------------
  logic [CAND_LANES-1:0] lane_used_s1;
  cpx_t [CAND_LANES-1:0] cand_sym_s1;
  cpx_t [CAND_LANES-1:0] cand_ref_s1;
  logic [CAND_LANES-1:0] lane_take_s1;
  cpx_t                  cand_last_s1;
  cpx_t                  cand_prev_q;
  logic                  cand_prev_valid_q;

  // Lane j holds pilot j of the word, at symbol position + j * P
  always_comb begin
    for (int j = 0; j < CAND_LANES; j++) begin
      logic [PILOT_IDX_W-1:0] symbol;

      case (in_spacing)
        2'd0:    symbol = {2'(j), in_position[3:0]};
        2'd1:    symbol = {1'(j), in_position[4:0]};
        default: symbol = in_position;
      endcase
      cand_sym_s1[j] = in_sym[symbol];
    end

    lane_used_s1[0] = 1'b1;
    lane_used_s1[1] = !in_spacing[1];
    lane_used_s1[2] = (in_spacing == 2'd0);
    lane_used_s1[3] = (in_spacing == 2'd0);

    case (in_spacing)
      2'd0:    cand_last_s1 = cand_sym_s1[3];
      2'd1:    cand_last_s1 = cand_sym_s1[1];
      default: cand_last_s1 = cand_sym_s1[0];
    endcase

    // Lane 0 pairs with the last candidate of the word before, which must be
    // of the same dwell and valid
    cand_ref_s1[0] = cand_prev_q;
    lane_take_s1[0] = in_scan && in_valid && lane_used_s1[0] && !in_dwell_first && cand_prev_valid_q;
    for (int j = 1; j < CAND_LANES; j++) begin
      cand_ref_s1[j]  = cand_sym_s1[j-1];
      lane_take_s1[j] = in_scan && in_valid && lane_used_s1[j];
    end
  end

  // Last candidate of the word, the reference of the next word's first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_prev_valid_q <= 1'b0;
    end else if (in_scan) begin
      cand_prev_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_scan) begin
      cand_prev_q <= cand_last_s1;
    end
  end

  // Quarter turns of conj(d[i]) for both sequences, turned by the slot
  turns_t seq_turns_s1;
  turns_t slot_turns_s1;

  always_comb begin
    for (int q = 0; q < SEQS; q++) begin
      logic [PILOT_SEQ_W-1:0] seq;

      seq = (q == 0) ? in_seq_x : in_seq_y;
      for (int i = 0; i < SHIFTS; i++) begin
        logic  [1:0] bits_now;
        logic  [1:0] bits_before;
        turn_t       turn_now;
        turn_t       turn_before;

        bits_now = seq[2*i+:2];
        bits_before = seq[2*((i+SHIFTS-1)%SHIFTS)+:2];
        turn_now = {bits_now[1], bits_now[1] ^ bits_now[0]};
        turn_before = {bits_before[1], bits_before[1] ^ bits_before[0]};
        seq_turns_s1[q][i] = turn_before - turn_now;
      end
      slot_turns_s1[q] = (PILOT_SEQ_W)'({seq_turns_s1[q], seq_turns_s1[q]} >> (2 * in_slot));
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: the four products of each differential product
  // --------------------------------------------------------------------------
  product_t [CAND_LANES-1:0] product_s2;
  logic     [CAND_LANES-1:0] lane_take_s2;
  turns_t                    turns_s2;

  always_ff @(posedge clk) begin
    if (in_scan) begin
      for (int j = 0; j < CAND_LANES; j++) begin
        product_s2[j].rr <= cand_sym_s1[j].re * cand_ref_s1[j].re;
        product_s2[j].ii <= cand_sym_s1[j].im * cand_ref_s1[j].im;
        product_s2[j].ir <= cand_sym_s1[j].im * cand_ref_s1[j].re;
        product_s2[j].ri <= cand_sym_s1[j].re * cand_ref_s1[j].im;
      end
      lane_take_s2 <= lane_take_s1;
      turns_s2     <= slot_turns_s1;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: cr and ci with the rounding constant
  // --------------------------------------------------------------------------
  diff_t  [CAND_LANES-1:0] diff_s3;
  logic   [CAND_LANES-1:0] lane_take_s3;
  turns_t                  turns_s3;

  always_ff @(posedge clk) begin
    if (word_ctl_s2.scan) begin
      for (int j = 0; j < CAND_LANES; j++) begin
        diff_s3[j].re <= DIFF_PRODUCT_W'(product_s2[j].rr) + DIFF_PRODUCT_W'(product_s2[j].ii)
            + ROUND_HALF;
        diff_s3[j].im <= DIFF_PRODUCT_W'(product_s2[j].ir) - DIFF_PRODUCT_W'(product_s2[j].ri)
            + ROUND_HALF;
      end
      lane_take_s3 <= lane_take_s2;
      turns_s3     <= turns_s2;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4: saturation to C and the negated components
  // --------------------------------------------------------------------------
  function automatic logic signed [TERM_W-1:0] round_sat(logic signed [DIFF_PRODUCT_W-1:0] value);
    logic signed [SAT_W-1:0] shifted;

    shifted = SAT_W'(value >>> ROUND_SHIFT);
    if (shifted > DIFF_MAX) begin
      return TERM_W'(DIFF_MAX);
    end else if (shifted < DIFF_MIN) begin
      return TERM_W'(DIFF_MIN);
    end
    return TERM_W'(shifted);
  endfunction

  lane_term_t [CAND_LANES-1:0] lane_term_s4;
  turns_t                      turns_s4;

  // A lane that takes no part adds zero to every correlator
  always_ff @(posedge clk) begin
    if (word_ctl_s3.scan) begin
      for (int j = 0; j < CAND_LANES; j++) begin
        logic signed [TERM_W-1:0] re;
        logic signed [TERM_W-1:0] im;

        re = lane_take_s3[j] ? round_sat(diff_s3[j].re) : '0;
        im = lane_take_s3[j] ? round_sat(diff_s3[j].im) : '0;
        lane_term_s4[j] <= '{re: re, im: im, neg_re: -re, neg_im: -im};
      end
      turns_s4 <= turns_s3;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 5: sum of the word's terms of each correlator
  // --------------------------------------------------------------------------
  word_sum_t word_sum_s5[PILOT_CORRELATORS];

  always_ff @(posedge clk) begin
    if (word_ctl_s4.scan) begin
      for (int q = 0; q < SEQS; q++) begin
        for (int s = 0; s < SHIFTS; s++) begin
          word_sum_t sum;

          sum = '0;
          for (int j = 0; j < CAND_LANES; j++) begin
            logic signed [TERM_W-1:0] term_re;
            logic signed [TERM_W-1:0] term_im;

            case (turns_s4[q][(s+j)%SHIFTS])
              TURN_ONE: begin
                term_re = lane_term_s4[j].re;
                term_im = lane_term_s4[j].im;
              end
              TURN_J: begin
                term_re = lane_term_s4[j].neg_im;
                term_im = lane_term_s4[j].re;
              end
              TURN_MINUS_ONE: begin
                term_re = lane_term_s4[j].neg_re;
                term_im = lane_term_s4[j].neg_im;
              end
              default: begin
                term_re = lane_term_s4[j].im;
                term_im = lane_term_s4[j].neg_re;
              end
            endcase
            sum.re = sum.re + WORD_TERM_W'(term_re);
            sum.im = sum.im + WORD_TERM_W'(term_im);
          end
          word_sum_s5[SHIFTS*q+s] <= sum;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 6: correlators, loaded by the first word of a dwell
  // --------------------------------------------------------------------------
  // The correlators take their enable and load from a copy of the stage 5
  // controls without reset, because a reset edge on the controls would start
  // the accumulation late in the clock. The copy loads zero in every clock of
  // a reset.
  corr_ctl_t corr_ctl_s5;

  always_ff @(posedge clk) begin
    corr_ctl_s5 <= '{scan: word_ctl_s4.scan, dwell_first: word_ctl_s4.dwell_first};
  end

  corr_t corr_s6[PILOT_CORRELATORS];

  always_ff @(posedge clk) begin
    if (corr_ctl_s5.scan) begin
      for (int n = 0; n < PILOT_CORRELATORS; n++) begin
        corr_t word;

        word.re = CORR_W'(word_sum_s5[n].re);
        word.im = CORR_W'(word_sum_s5[n].im);
        if (corr_ctl_s5.dwell_first) begin
          corr_s6[n] <= word;
        end else begin
          corr_s6[n].re <= corr_s6[n].re + word.re;
          corr_s6[n].im <= corr_s6[n].im + word.im;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Dwell control pipeline, stages 6 to 13
  // --------------------------------------------------------------------------
  logic       dwell_end_s6;
  dwell_tag_t dwell_tag_s6;
  logic       dwell_end_s7;
  dwell_tag_t dwell_tag_s7;
  logic       dwell_end_s8;
  dwell_tag_t dwell_tag_s8;
  logic       dwell_end_s12;
  dwell_tag_t dwell_tag_s12;
  logic       scan_end_s13;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dwell_end_s6 <= 1'b0;
      dwell_tag_s6 <= '0;
      dwell_end_s7 <= 1'b0;
      dwell_tag_s7 <= '0;
      dwell_end_s8 <= 1'b0;
      dwell_tag_s8 <= '0;
      scan_end_s13 <= 1'b0;
    end else begin
      dwell_end_s6 <= word_ctl_s5.scan && word_ctl_s5.dwell_last;
      dwell_tag_s6 <= '{
          scan_first: word_ctl_s5.scan_first,
          scan_last: word_ctl_s5.scan_last,
          position: word_ctl_s5.position
      };
      dwell_end_s7 <= dwell_end_s6;
      dwell_tag_s7 <= dwell_tag_s6;
      dwell_end_s8 <= dwell_end_s7;
      dwell_tag_s8 <= dwell_tag_s7;
      scan_end_s13 <= dwell_end_s12 && dwell_tag_s12.scan_last;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 7: component magnitudes, their larger and smaller
  // --------------------------------------------------------------------------
  logic [MAG_W-1:0] mag_high_s7[PILOT_CORRELATORS];
  logic [MAG_W-1:0] mag_low_s7 [PILOT_CORRELATORS];

  // Both components stay below 2^24 in magnitude, 511 terms of at most 2^15
  always_ff @(posedge clk) begin
    if (dwell_end_s6) begin
      for (int n = 0; n < PILOT_CORRELATORS; n++) begin
        logic [MAG_W-1:0] abs_re;
        logic [MAG_W-1:0] abs_im;

        abs_re = MAG_W'(corr_s6[n].re[CORR_W-1] ? -corr_s6[n].re : corr_s6[n].re);
        abs_im = MAG_W'(corr_s6[n].im[CORR_W-1] ? -corr_s6[n].im : corr_s6[n].im);
        mag_high_s7[n] <= (abs_re > abs_im) ? abs_re : abs_im;
        mag_low_s7[n]  <= (abs_re > abs_im) ? abs_im : abs_re;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 8: magnitude
  // --------------------------------------------------------------------------
  logic [MAG_W-1:0] mag_s8[PILOT_CORRELATORS];

  always_ff @(posedge clk) begin
    if (dwell_end_s7) begin
      for (int n = 0; n < PILOT_CORRELATORS; n++) begin
        logic [MAG_W+1:0] low_three;

        low_three = (MAG_W + 2)'(mag_low_s7[n]) + {mag_low_s7[n], 1'b0};
        mag_s8[n] <= mag_high_s7[n] + MAG_W'(low_three >> 3);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stages 9 to 12: dwell sum and winner
  // --------------------------------------------------------------------------
  logic [ DWELL_SUM_W-1:0] dwell_sum_s12;
  logic [       MAG_W-1:0] dwell_mag_s12;
  logic [CORR_INDEX_W-1:0] dwell_index_s12;

  bmj_pilot_scan_tree #(
      .TERMS(PILOT_CORRELATORS),
      .TAG_W($bits(dwell_tag_t))
  ) u_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dwell_end_s8),
      .in_tag   (dwell_tag_s8),
      .in_mag   (mag_s8),
      .out_valid(dwell_end_s12),
      .out_tag  (dwell_tag_s12),
      .out_sum  (dwell_sum_s12),
      .out_mag  (dwell_mag_s12),
      .out_index(dwell_index_s12)
  );

  // --------------------------------------------------------------------------
  // Stage 13: best candidate of the scan and five times its dwell sum
  // --------------------------------------------------------------------------
  logic [       MAG_W-1:0] best_mag_s13;
  logic [      PEAK_W-1:0] best_sum_five_s13;
  logic [CORR_INDEX_W-1:0] best_index_s13;
  logic [ PILOT_IDX_W-1:0] best_position_s13;
  logic                    best_load_s12;

  assign best_load_s12 = dwell_end_s12 && (dwell_tag_s12.scan_first || (dwell_mag_s12 > best_mag_s13));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_mag_s13      <= '0;
      best_sum_five_s13 <= '0;
      best_index_s13    <= '0;
      best_position_s13 <= '0;
    end else if (best_load_s12) begin
      best_mag_s13      <= dwell_mag_s12;
      best_sum_five_s13 <= PEAK_W'(dwell_sum_s12) * PEAK_W'(PILOT_PEAK_FACTOR);
      best_index_s13    <= dwell_index_s12;
      best_position_s13 <= dwell_tag_s12.position;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 14: peak test and result
  // --------------------------------------------------------------------------
  logic [PEAK_W-1:0] best_mag_scaled_s13;

  assign best_mag_scaled_s13 = PEAK_W'({best_mag_s13, CORR_INDEX_W'(0)});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_done        <= 1'b0;
      out_pass        <= 1'b0;
      out_sequence_id <= 1'b0;
      out_shift       <= '0;
      out_position    <= '0;
    end else begin
      out_done <= scan_end_s13;
      if (scan_end_s13) begin
        out_pass        <= best_mag_scaled_s13 > best_sum_five_s13;
        out_sequence_id <= best_index_s13[CORR_INDEX_W-1];
        out_shift       <= best_index_s13[PILOT_IDX_W-1:0];
        out_position    <= best_position_s13;
      end
    end
  end

endmodule
