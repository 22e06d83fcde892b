// ============================================================================
// bmj_foe_est.sv
// Fourth-power correlation and its average over words
// ============================================================================

module bmj_foe_est
  import bmj_pkg::*;
#(
    parameter int AVG_W = 27
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic        [      3:0] cfg_avg_log2,
    input  cpx_t        [ SYMS-1:0] in_x,
    input  cpx_t        [ SYMS-1:0] in_y,
    input  logic                    in_valid,
    input  logic                    in_ring_select,  // 16QAM word, inner ring and corners only
    output logic                    out_valid,
    output logic signed [AVG_W-1:0] out_re,
    output logic signed [AVG_W-1:0] out_im
);

  // Pairs (2k, 2k+1) of each polarization, earlier symbol first
  localparam int PAIR_STRIDE = 2;
  localparam int PAIRS = SYMS / PAIR_STRIDE;
  localparam int TERMS = 2 * PAIRS;
  localparam int POINTS = 2 * TERMS;
  localparam int PROD_W = 2 * SAMPLE_W;
  localparam int SQ_SHIFT = 12;
  localparam int QUAD_SHIFT = 13;
  localparam int INNER_SHIFT = 8;
  localparam int CORR_SHIFT = 12;
  localparam int CORR_W = PROD_W + 1 - CORR_SHIFT;
  localparam int GROUP_W = CORR_W + 2;
  localparam int QUAD_W = CORR_W + 4;
  localparam int WORD_W = CORR_W + 6;
  localparam int ACC_W = WORD_W + 15;

  // Round to nearest at every shift, so the angle has no truncation bias
  localparam logic signed [PROD_W:0] SQ_HALF = (PROD_W + 1)'(1) <<< (SQ_SHIFT - 1);
  localparam logic signed [PROD_W:0] SQ_HALF_1 = (PROD_W + 1)'(1) <<< (SQ_SHIFT - 2);
  localparam logic signed [PROD_W:0] QD_HALF = (PROD_W + 1)'(1) <<< (QUAD_SHIFT - 1);
  localparam logic signed [PROD_W:0] QD_HALF_1 = (PROD_W + 1)'(1) <<< (QUAD_SHIFT - 2);
  localparam logic signed [PROD_W:0] IN_HALF = (PROD_W + 1)'(1) <<< (INNER_SHIFT - 1);
  localparam logic signed [PROD_W:0] IN_HALF_1 = (PROD_W + 1)'(1) <<< (INNER_SHIFT - 2);
  localparam logic signed [PROD_W:0] CR_HALF = (PROD_W + 1)'(1) <<< (CORR_SHIFT - 1);
  localparam int COUNT_W = 16;

  // Ring edges of the radius-directed equalizer on re^2 + im^2, so that
  // floor(power / 2^12) below 2145 is the inner ring and from 5615 a corner
  localparam int POWER_W = PROD_W;
  localparam logic [POWER_W-1:0] INNER_BELOW = POWER_W'(2145) << 12;
  localparam logic [POWER_W-1:0] CORNER_FROM = POWER_W'(5615) << 12;

  // --------------------------------------------------------------------------
  // Subset
  // --------------------------------------------------------------------------
  cpx_t [POINTS-1:0] point_s1;
  logic [       9:0] valid_q;
  logic              ring_s1;
  logic              ring_s2;

  always_ff @(posedge clk) begin
    for (int k = 0; k < PAIRS; k++) begin
      point_s1[2*k]         <= in_x[PAIR_STRIDE*k];
      point_s1[2*k+1]       <= in_x[PAIR_STRIDE*k+1];
      point_s1[TERMS+2*k]   <= in_y[PAIR_STRIDE*k];
      point_s1[TERMS+2*k+1] <= in_y[PAIR_STRIDE*k+1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[8:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    ring_s1 <= in_ring_select;
    ring_s2 <= ring_s1;
  end

  // --------------------------------------------------------------------------
  // Square, twice
  // --------------------------------------------------------------------------
  function automatic logic signed [SAMPLE_W-1:0] saturate(logic signed [PROD_W:0] value);
    localparam logic signed [PROD_W:0] Max = (PROD_W + 1)'((1 << (SAMPLE_W - 1)) - 1);
    localparam logic signed [PROD_W:0] Min = -(PROD_W + 1)'(1 << (SAMPLE_W - 1));
    if (value > Max) begin
      return SAMPLE_W'(Max);
    end else if (value < Min) begin
      return SAMPLE_W'(Min);
    end
    return SAMPLE_W'(value);
  endfunction

  logic signed [PROD_W-1:0] re_re_s2  [POINTS];
  logic signed [PROD_W-1:0] im_im_s2  [POINTS];
  logic signed [PROD_W-1:0] re_im_s2  [POINTS];
  cpx_t                     square_s3 [POINTS];
  logic signed [PROD_W-1:0] re_re_s4  [POINTS];
  logic signed [PROD_W-1:0] im_im_s4  [POINTS];
  logic signed [PROD_W-1:0] re_im_s4  [POINTS];
  cpx_t                     quartic_s5[POINTS];

  always_ff @(posedge clk) begin
    for (int p = 0; p < POINTS; p++) begin
      re_re_s2[p] <= point_s1[p].re * point_s1[p].re;
      im_im_s2[p] <= point_s1[p].im * point_s1[p].im;
      re_im_s2[p] <= point_s1[p].re * point_s1[p].im;

      square_s3[p].re <= saturate(
          ((PROD_W + 1)'(re_re_s2[p]) - (PROD_W + 1)'(im_im_s2[p]) + SQ_HALF) >>> SQ_SHIFT
      );
      square_s3[p].im <= saturate(((PROD_W + 1)'(re_im_s2[p]) + SQ_HALF_1) >>> (SQ_SHIFT - 1));

      re_re_s4[p] <= square_s3[p].re * square_s3[p].re;
      im_im_s4[p] <= square_s3[p].im * square_s3[p].im;
      re_im_s4[p] <= square_s3[p].re * square_s3[p].im;

    end
  end

  // --------------------------------------------------------------------------
  // Ring classes and fourth power
  // --------------------------------------------------------------------------
  // Under ring select a middle-ring point gives zero and an inner point
  // takes the shorter shift, so both rings weigh in the sum
  logic                      inner_s3         [POINTS];
  logic                      middle_s3        [POINTS];
  logic                      inner_s4         [POINTS];
  logic                      middle_s4        [POINTS];
  logic signed [   PROD_W:0] quartic_re_sum_s4[POINTS];
  logic signed [   PROD_W:0] quartic_im_sum_s4[POINTS];
  logic        [POWER_W-1:0] power_s2         [POINTS];

  always_comb begin
    for (int p = 0; p < POINTS; p++) begin
      power_s2[p] = unsigned'(re_re_s2[p]) + unsigned'(im_im_s2[p]);
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < POINTS; p++) begin
      inner_s3[p]  <= ring_s2 && power_s2[p] < INNER_BELOW;
      middle_s3[p] <= ring_s2 && power_s2[p] >= INNER_BELOW && power_s2[p] < CORNER_FROM;
      inner_s4[p]  <= inner_s3[p];
      middle_s4[p] <= middle_s3[p];
    end
  end

  always_comb begin
    for (int p = 0; p < POINTS; p++) begin
      quartic_re_sum_s4[p] = (PROD_W + 1)'(re_re_s4[p]) - (PROD_W + 1)'(im_im_s4[p])
          + (inner_s4[p] ? IN_HALF : QD_HALF);
      quartic_im_sum_s4[p] = (PROD_W + 1)'(re_im_s4[p]) + (inner_s4[p] ? IN_HALF_1 : QD_HALF_1);
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < POINTS; p++) begin
      if (middle_s4[p]) begin
        quartic_s5[p] <= '0;
      end else if (inner_s4[p]) begin
        quartic_s5[p].re <= saturate(quartic_re_sum_s4[p] >>> INNER_SHIFT);
        quartic_s5[p].im <= saturate(quartic_im_sum_s4[p] >>> (INNER_SHIFT - 1));
      end else begin
        quartic_s5[p].re <= saturate(quartic_re_sum_s4[p] >>> QUAD_SHIFT);
        quartic_s5[p].im <= saturate(quartic_im_sum_s4[p] >>> (QUAD_SHIFT - 1));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Correlation with the predecessor
  // --------------------------------------------------------------------------
  logic signed [PROD_W-1:0] cur_prev_rr_s6[TERMS];
  logic signed [PROD_W-1:0] cur_prev_ii_s6[TERMS];
  logic signed [PROD_W-1:0] cur_prev_ir_s6[TERMS];
  logic signed [PROD_W-1:0] cur_prev_ri_s6[TERMS];
  logic signed [CORR_W-1:0] corr_re_s7    [TERMS];
  logic signed [CORR_W-1:0] corr_im_s7    [TERMS];

  always_ff @(posedge clk) begin
    for (int t = 0; t < TERMS; t++) begin
      cur_prev_rr_s6[t] <= quartic_s5[2*t+1].re * quartic_s5[2*t].re;
      cur_prev_ii_s6[t] <= quartic_s5[2*t+1].im * quartic_s5[2*t].im;
      cur_prev_ir_s6[t] <= quartic_s5[2*t+1].im * quartic_s5[2*t].re;
      cur_prev_ri_s6[t] <= quartic_s5[2*t+1].re * quartic_s5[2*t].im;

      corr_re_s7[t] <= CORR_W'(((PROD_W + 1)'(cur_prev_rr_s6[t]) + (PROD_W + 1)'(cur_prev_ii_s6[t])
                                + CR_HALF) >>> CORR_SHIFT);
      corr_im_s7[t] <= CORR_W'(((PROD_W + 1)'(cur_prev_ir_s6[t]) - (PROD_W + 1)'(cur_prev_ri_s6[t])
                                + CR_HALF) >>> CORR_SHIFT);
    end
  end

  // --------------------------------------------------------------------------
  // Word sum, four terms per stage
  // --------------------------------------------------------------------------
  localparam int GROUPS = TERMS / 4;
  localparam int QUADS = GROUPS / 4;

  logic signed [GROUP_W-1:0] group_re_s8 [GROUPS];
  logic signed [GROUP_W-1:0] group_im_s8 [GROUPS];
  logic signed [ QUAD_W-1:0] quad_re_s9  [ QUADS];
  logic signed [ QUAD_W-1:0] quad_im_s9  [ QUADS];
  logic signed [ WORD_W-1:0] word_re_s10;
  logic signed [ WORD_W-1:0] word_im_s10;

  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      group_re_s8[g] <= GROUP_W'(corr_re_s7[4*g]) + GROUP_W'(corr_re_s7[4*g+1])
                      + GROUP_W'(corr_re_s7[4*g+2]) + GROUP_W'(corr_re_s7[4*g+3]);
      group_im_s8[g] <= GROUP_W'(corr_im_s7[4*g]) + GROUP_W'(corr_im_s7[4*g+1])
                      + GROUP_W'(corr_im_s7[4*g+2]) + GROUP_W'(corr_im_s7[4*g+3]);
    end
    for (int q = 0; q < QUADS; q++) begin
      quad_re_s9[q] <= QUAD_W'(group_re_s8[4*q]) + QUAD_W'(group_re_s8[4*q+1])
                     + QUAD_W'(group_re_s8[4*q+2]) + QUAD_W'(group_re_s8[4*q+3]);
      quad_im_s9[q] <= QUAD_W'(group_im_s8[4*q]) + QUAD_W'(group_im_s8[4*q+1])
                     + QUAD_W'(group_im_s8[4*q+2]) + QUAD_W'(group_im_s8[4*q+3]);
    end
    word_re_s10 <= WORD_W'(quad_re_s9[0]) + WORD_W'(quad_re_s9[1])
                 + WORD_W'(quad_re_s9[2]) + WORD_W'(quad_re_s9[3]);
    word_im_s10 <= WORD_W'(quad_im_s9[0]) + WORD_W'(quad_im_s9[1])
                 + WORD_W'(quad_im_s9[2]) + WORD_W'(quad_im_s9[3]);
  end

  // --------------------------------------------------------------------------
  // Average over valid words
  // --------------------------------------------------------------------------
  logic signed [  ACC_W-1:0] acc_re_q;
  logic signed [  ACC_W-1:0] acc_im_q;
  logic signed [  ACC_W-1:0] acc_re_next;
  logic signed [  ACC_W-1:0] acc_im_next;
  logic        [COUNT_W-1:0] count_q;
  logic        [COUNT_W-1:0] count_last;
  logic                      period_end;
  logic                      done_s11;
  logic signed [  ACC_W-1:0] total_re_s11;
  logic signed [  ACC_W-1:0] total_im_s11;

  assign acc_re_next = acc_re_q + ACC_W'(word_re_s10);
  assign acc_im_next = acc_im_q + ACC_W'(word_im_s10);
  assign count_last  = (COUNT_W'(1) << cfg_avg_log2) - COUNT_W'(1);
  assign period_end  = valid_q[9] && (count_q >= count_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_re_q <= '0;
      acc_im_q <= '0;
      count_q  <= '0;
      done_s11 <= 1'b0;
    end else begin
      done_s11 <= period_end;
      if (period_end) begin
        acc_re_q <= '0;
        acc_im_q <= '0;
        count_q  <= '0;
      end else if (valid_q[9]) begin
        acc_re_q <= acc_re_next;
        acc_im_q <= acc_im_next;
        count_q  <= count_q + COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (period_end) begin
      total_re_s11 <= acc_re_next;
      total_im_s11 <= acc_im_next;
    end
  end

  // --------------------------------------------------------------------------
  // Normalize by the period length
  // --------------------------------------------------------------------------
  logic [3:0] avg_log2_s11;

  always_ff @(posedge clk) begin
    avg_log2_s11 <= cfg_avg_log2;
  end

  always_ff @(posedge clk) begin
    out_re <= AVG_W'(total_re_s11 >>> avg_log2_s11);
    out_im <= AVG_W'(total_im_s11 >>> avg_log2_s11);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= done_s11;
    end
  end

endmodule
