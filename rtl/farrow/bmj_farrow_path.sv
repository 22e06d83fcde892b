// ============================================================================
// bmj_farrow_path.sv
// Five-tap cubic Farrow filter for one real stream
// ============================================================================

module bmj_farrow_path
  import bmj_pkg::*;
#(
    parameter int SAMPLES = LANES,
    parameter int POW_W   = 17
) (
    input  logic                                    clk,
    input  logic signed [SAMPLES-1:0][SAMPLE_W-1:0] in_word_s0,
    input  logic signed [        1:0][SAMPLE_W-1:0] in_next_head,
    input  logic signed [  POW_W-1:0]               in_mu1_s3,
    input  logic signed [  POW_W-1:0]               in_mu2_s3,
    input  logic signed [  POW_W-1:0]               in_mu3_s3,
    output logic signed [SAMPLES-1:0][SAMPLE_W-1:0] out_word
);

  localparam int HALF_SPAN = 2;
  localparam int SPAN_W = SAMPLES + 2 * HALF_SPAN;
  localparam int PRE_W = SAMPLE_W + 1;
  localparam int COEF_W = 16;
  localparam int COEF_FRAC = 14;
  localparam int PROD_W = PRE_W + COEF_W;
  localparam int BRANCH_W = PRE_W + 4;
  localparam int BSUM_W = PROD_W + 2;
  localparam int BRANCH_FRAC = 2;
  localparam int BRANCH_DROP = COEF_FRAC - BRANCH_FRAC;
  localparam int TERM_W = BRANCH_W + POW_W;
  localparam int TERM_FRAC = BRANCH_FRAC + POW_W - 1;
  localparam int ACC_W = TERM_W + 3;
  localparam int SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1;

  // Branch coefficients, 2^14 = 1.0, from a least-squares fit over |f| <= 0.28 Fs
  localparam logic signed [COEF_W-1:0] C11 = 16'sd12830;
  localparam logic signed [COEF_W-1:0] C12 = -16'sd2723;
  localparam logic signed [COEF_W-1:0] C20 = -16'sd21407;
  localparam logic signed [COEF_W-1:0] C21 = 16'sd11637;
  localparam logic signed [COEF_W-1:0] C22 = -16'sd959;
  localparam logic signed [COEF_W-1:0] C31 = -16'sd5073;
  localparam logic signed [COEF_W-1:0] C32 = 16'sd3040;

  // --------------------------------------------------------------------------
  // Span of the word with two samples on each side
  // --------------------------------------------------------------------------
  logic signed [       1:0][SAMPLE_W-1:0] prev_tail_q;
  logic signed [SPAN_W-1:0][SAMPLE_W-1:0] span;

  always_ff @(posedge clk) begin
    prev_tail_q <= in_word_s0[SAMPLES-1:SAMPLES-2];
  end

  assign span = {in_next_head, in_word_s0, prev_tail_q};

  // --------------------------------------------------------------------------
  // Symmetric and antisymmetric pre-sums
  // --------------------------------------------------------------------------
  logic signed [SAMPLES-1:0][PRE_W-1:0]    diff1_s1;
  logic signed [SAMPLES-1:0][PRE_W-1:0]    diff2_s1;
  logic signed [SAMPLES-1:0][PRE_W-1:0]    sum1_s1;
  logic signed [SAMPLES-1:0][PRE_W-1:0]    sum2_s1;
  logic signed [SAMPLES-1:0][SAMPLE_W-1:0] center_s1;

  always_ff @(posedge clk) begin
    for (int n = 0; n < SAMPLES; n++) begin
      diff1_s1[n]  <= PRE_W'($signed(span[n+3])) - PRE_W'($signed(span[n+1]));
      diff2_s1[n]  <= PRE_W'($signed(span[n+4])) - PRE_W'($signed(span[n]));
      sum1_s1[n]   <= PRE_W'($signed(span[n+3])) + PRE_W'($signed(span[n+1]));
      sum2_s1[n]   <= PRE_W'($signed(span[n+4])) + PRE_W'($signed(span[n]));
      center_s1[n] <= span[n+2];
    end
  end

  // --------------------------------------------------------------------------
  // Branch products
  // --------------------------------------------------------------------------
  logic signed [SAMPLES-1:0][6:0][PROD_W-1:0] prod_s2;
  logic signed [SAMPLES-1:0][SAMPLE_W-1:0]    center_s2;

  always_ff @(posedge clk) begin
    for (int n = 0; n < SAMPLES; n++) begin
      prod_s2[n][0] <= $signed(diff1_s1[n]) * C11;
      prod_s2[n][1] <= $signed(diff2_s1[n]) * C12;
      prod_s2[n][2] <= $signed(PRE_W'($signed(center_s1[n]))) * C20;
      prod_s2[n][3] <= $signed(sum1_s1[n]) * C21;
      prod_s2[n][4] <= $signed(sum2_s1[n]) * C22;
      prod_s2[n][5] <= $signed(diff1_s1[n]) * C31;
      prod_s2[n][6] <= $signed(diff2_s1[n]) * C32;
    end
    center_s2 <= center_s1;
  end

  // --------------------------------------------------------------------------
  // Branch sums, rounded to two fraction bits
  // --------------------------------------------------------------------------
  logic signed [SAMPLES-1:0][         2:0][BRANCH_W-1:0] branch_s3;
  logic signed [SAMPLES-1:0][SAMPLE_W-1:0]               center_s3;

  localparam logic signed [BSUM_W-1:0] BRANCH_HALF = BSUM_W'(1 << (BRANCH_DROP - 1));

  function automatic logic signed [BRANCH_W-1:0] branch_round(
      input logic signed [BSUM_W-1:0] value);
    return BRANCH_W'(value >>> BRANCH_DROP);
  endfunction

  always_ff @(posedge clk) begin
    for (int n = 0; n < SAMPLES; n++) begin
      branch_s3[n][0] <= branch_round(
          (BSUM_W'($signed(prod_s2[n][0])) + BSUM_W'($signed(prod_s2[n][1]))) + BRANCH_HALF
      );
      branch_s3[n][1] <= branch_round(
          (BSUM_W'($signed(
              prod_s2[n][2]
          )) + BSUM_W'($signed(
              prod_s2[n][3]
          ))) + (BSUM_W'($signed(
              prod_s2[n][4])) + BRANCH_HALF)
      );
      branch_s3[n][2] <= branch_round(
          (BSUM_W'($signed(prod_s2[n][5])) + BSUM_W'($signed(prod_s2[n][6]))) + BRANCH_HALF
      );
    end
    center_s3 <= center_s2;
  end

  // --------------------------------------------------------------------------
  // Power products
  // --------------------------------------------------------------------------
  logic signed [SAMPLES-1:0][2:0][TERM_W-1:0] term_s4;
  logic signed [SAMPLES-1:0][SAMPLE_W-1:0]    center_s4;

  always_ff @(posedge clk) begin
    for (int n = 0; n < SAMPLES; n++) begin
      term_s4[n][0] <= $signed(branch_s3[n][0]) * in_mu1_s3;
      term_s4[n][1] <= $signed(branch_s3[n][1]) * in_mu2_s3;
      term_s4[n][2] <= $signed(branch_s3[n][2]) * in_mu3_s3;
    end
    center_s4 <= center_s3;
  end

  // --------------------------------------------------------------------------
  // Polynomial sum, rounding and saturation
  // --------------------------------------------------------------------------
  logic signed [SAMPLES-1:0][ACC_W-1:0]    acc_s5;
  logic signed [SAMPLES-1:0][SAMPLE_W-1:0] sample_s6;

  always_ff @(posedge clk) begin
    for (int n = 0; n < SAMPLES; n++) begin
      acc_s5[n] <= ((ACC_W'($signed(center_s4[n])) <<< TERM_FRAC) + ACC_W'(1 << (TERM_FRAC - 1)) +
                    ACC_W'($signed(term_s4[n][0]))) +
          (ACC_W'($signed(term_s4[n][1])) + ACC_W'($signed(term_s4[n][2])));
    end
  end

  logic signed [SAMPLES-1:0][ACC_W-1:0] acc_shifted_s5;

  always_comb begin
    for (int n = 0; n < SAMPLES; n++) begin
      acc_shifted_s5[n] = $signed(acc_s5[n]) >>> TERM_FRAC;
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < SAMPLES; n++) begin
      if ($signed(acc_shifted_s5[n]) > ACC_W'(SAMPLE_MAX)) begin
        sample_s6[n] <= SAMPLE_W'(SAMPLE_MAX);
      end else if ($signed(acc_shifted_s5[n]) < -ACC_W'(SAMPLE_MAX + 1)) begin
        sample_s6[n] <= SAMPLE_W'(-(SAMPLE_MAX + 1));
      end else begin
        sample_s6[n] <= SAMPLE_W'(acc_shifted_s5[n]);
      end
    end
  end

  always_ff @(posedge clk) begin
    out_word <= sample_s6;
  end

endmodule
