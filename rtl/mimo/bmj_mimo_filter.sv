// ============================================================================
// bmj_mimo_filter.sv
// Butterfly FIR, 15 taps per path, decimating by two
// ============================================================================

module bmj_mimo_filter
  import bmj_pkg::*;
  import bmj_mimo_pkg::*;
(
    input  logic                     clk,
    input  cpx_t         [LANES-1:0] in_x,
    input  cpx_t         [LANES-1:0] in_y,
    input  tap_bank_t                in_taps,
    output cpx_t         [ SYMS-1:0] out_x,
    output cpx_t         [ SYMS-1:0] out_y,
    output grad_window_t             out_window_x,
    output grad_window_t             out_window_y
);

  localparam int TAIL = TAP_CENTER;  // samples of the word before
  localparam int HEAD = TAPS - TAP_CENTER - 2;  // samples of the word after
  localparam int TERMS = POLS * TAPS;  // complex products per output
  localparam int GROUPS_S2 = (2 * TERMS + 3) / 4;  // 15 sums of four terms
  localparam int GROUPS_S3 = (GROUPS_S2 + 3) / 4;  // 4 sums
  localparam int ROUND_HALF = 1 << (TAP_FRAC - 1);
  localparam int SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1;
  localparam int SAMPLE_MIN = -(1 << (SAMPLE_W - 1));

  typedef logic signed [PROD_W-1:0] product_t;
  typedef logic signed [FILT_SUM_W-1:0] sum_t;

  function automatic logic signed [SAMPLE_W-1:0] round_sample(input sum_t value);
    sum_t shifted;
    shifted = (value + sum_t'(ROUND_HALF)) >>> TAP_FRAC;
    if (shifted > sum_t'(SAMPLE_MAX)) begin
      return SAMPLE_W'(SAMPLE_MAX);
    end else if (shifted < sum_t'(SAMPLE_MIN)) begin
      return SAMPLE_W'(SAMPLE_MIN);
    end
    return shifted[SAMPLE_W-1:0];
  endfunction

  // --------------------------------------------------------------------------
  // Word history
  // --------------------------------------------------------------------------
  cpx_t [LANES-1:0] center_x_s0;
  cpx_t [LANES-1:0] center_y_s0;
  cpx_t [ TAIL-1:0] tail_x_s0;
  cpx_t [ TAIL-1:0] tail_y_s0;

  always_ff @(posedge clk) begin
    center_x_s0 <= in_x;
    center_y_s0 <= in_y;
    tail_x_s0   <= center_x_s0[LANES-1-:TAIL];
    tail_y_s0   <= center_y_s0[LANES-1-:TAIL];
  end

  // --------------------------------------------------------------------------
  // Sample window, index n holds sample n - 7 of the center word
  // --------------------------------------------------------------------------
  // The head of the next word is taken straight from the input port, which
  // the Farrow drives from its output register. Registering it would cost
  // one more word of latency.
  cpx_t window_s0[POLS][WINDOW];

  always_comb begin
    for (int n = 0; n < TAIL; n++) begin
      window_s0[0][n] = tail_x_s0[n];
      window_s0[1][n] = tail_y_s0[n];
    end
    for (int n = 0; n < LANES; n++) begin
      window_s0[0][TAIL+n] = center_x_s0[n];
      window_s0[1][TAIL+n] = center_y_s0[n];
    end
    for (int n = 0; n < HEAD; n++) begin
      window_s0[0][TAIL+LANES+n] = in_x[n];
      window_s0[1][TAIL+LANES+n] = in_y[n];
    end
  end

  // --------------------------------------------------------------------------
  // Products
  // --------------------------------------------------------------------------
  product_t product_rr_s1[POLS][SYMS][TERMS];
  product_t product_ii_s1[POLS][SYMS][TERMS];
  product_t product_ri_s1[POLS][SYMS][TERMS];
  product_t product_ir_s1[POLS][SYMS][TERMS];

  always_ff @(posedge clk) begin
    for (int o = 0; o < POLS; o++) begin
      for (int i = 0; i < SYMS; i++) begin
        for (int p = 0; p < POLS; p++) begin
          for (int k = 0; k < TAPS; k++) begin
            product_rr_s1[o][i][p*TAPS+k] <= in_taps[o*POLS+p][k].re * window_s0[p][2*i+k].re;
            product_ii_s1[o][i][p*TAPS+k] <= in_taps[o*POLS+p][k].im * window_s0[p][2*i+k].im;
            product_ri_s1[o][i][p*TAPS+k] <= in_taps[o*POLS+p][k].re * window_s0[p][2*i+k].im;
            product_ir_s1[o][i][p*TAPS+k] <= in_taps[o*POLS+p][k].im * window_s0[p][2*i+k].re;
          end
        end
      end
    end
  end

  // Gradient windows leave beside the products
  always_ff @(posedge clk) begin
    for (int g = 0; g < GRAD_SYMS; g++) begin
      for (int k = 0; k < TAPS; k++) begin
        out_window_x[g][k] <= window_s0[0][2*g*GRAD_STRIDE+k];
        out_window_y[g][k] <= window_s0[1][2*g*GRAD_STRIDE+k];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Adder tree, two levels per stage
  // --------------------------------------------------------------------------
  sum_t re_s2[POLS][SYMS] [GROUPS_S2];
  sum_t im_s2[POLS][SYMS] [GROUPS_S2];
  sum_t re_s3[POLS][SYMS] [GROUPS_S3];
  sum_t im_s3[POLS][SYMS] [GROUPS_S3];
  sum_t re_s4[POLS][SYMS];
  sum_t im_s4[POLS][SYMS];

  always_ff @(posedge clk) begin
    for (int o = 0; o < POLS; o++) begin
      for (int i = 0; i < SYMS; i++) begin
        for (int j = 0; j < GROUPS_S2; j++) begin
          re_s2[o][i][j] <= sum_t'(product_rr_s1[o][i][2*j]) - sum_t'(product_ii_s1[o][i][2*j])
              + sum_t'(product_rr_s1[o][i][2*j+1]) - sum_t'(product_ii_s1[o][i][2*j+1]);
          im_s2[o][i][j] <= sum_t'(product_ri_s1[o][i][2*j]) + sum_t'(product_ir_s1[o][i][2*j])
              + sum_t'(product_ri_s1[o][i][2*j+1]) + sum_t'(product_ir_s1[o][i][2*j+1]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int o = 0; o < POLS; o++) begin
      for (int i = 0; i < SYMS; i++) begin
        for (int j = 0; j < GROUPS_S3 - 1; j++) begin
          re_s3[o][i][j] <= re_s2[o][i][4*j] + re_s2[o][i][4*j+1]
              + re_s2[o][i][4*j+2] + re_s2[o][i][4*j+3];
          im_s3[o][i][j] <= im_s2[o][i][4*j] + im_s2[o][i][4*j+1]
              + im_s2[o][i][4*j+2] + im_s2[o][i][4*j+3];
        end
        re_s3[o][i][GROUPS_S3-1] <= re_s2[o][i][GROUPS_S2-3] + re_s2[o][i][GROUPS_S2-2]
            + re_s2[o][i][GROUPS_S2-1];
        im_s3[o][i][GROUPS_S3-1] <= im_s2[o][i][GROUPS_S2-3] + im_s2[o][i][GROUPS_S2-2]
            + im_s2[o][i][GROUPS_S2-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int o = 0; o < POLS; o++) begin
      for (int i = 0; i < SYMS; i++) begin
        re_s4[o][i] <= re_s3[o][i][0] + re_s3[o][i][1] + re_s3[o][i][2] + re_s3[o][i][3];
        im_s4[o][i] <= im_s3[o][i][0] + im_s3[o][i][1] + im_s3[o][i][2] + im_s3[o][i][3];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Rounding to the symbol scale
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int i = 0; i < SYMS; i++) begin
      out_x[i].re <= round_sample(re_s4[0][i]);
      out_x[i].im <= round_sample(im_s4[0][i]);
      out_y[i].re <= round_sample(re_s4[1][i]);
      out_y[i].im <= round_sample(im_s4[1][i]);
    end
  end

endmodule
