// ============================================================================
// bmj_mimo_filter_slice.sv
// Butterfly products and adder tree of a few symbols
// ============================================================================

module bmj_mimo_filter_slice
  import bmj_pkg::*;
  import bmj_mimo_pkg::*;
#(
    parameter  int SYMBOLS = SLICE_SYMS,
    localparam int SPAN    = 2 * SYMBOLS + TAPS - 2
) (
    input  logic                    clk,
    input  cpx_t      [   SPAN-1:0] in_window_x,
    input  cpx_t      [   SPAN-1:0] in_window_y,
    input  tap_bank_t               in_taps,
    output cpx_t      [SYMBOLS-1:0] out_x,
    output cpx_t      [SYMBOLS-1:0] out_y
);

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
  // Window, index n holds sample 2 * i0 + n - 7 of the word, i0 the first
  // symbol of the slice
  // --------------------------------------------------------------------------
  cpx_t window_s0[POLS][SPAN];

  always_comb begin
    for (int n = 0; n < SPAN; n++) begin
      window_s0[0][n] = in_window_x[n];
      window_s0[1][n] = in_window_y[n];
    end
  end

  // --------------------------------------------------------------------------
  // Products
  // --------------------------------------------------------------------------
  product_t product_rr_s1[POLS][SYMBOLS][TERMS];
  product_t product_ii_s1[POLS][SYMBOLS][TERMS];
  product_t product_ri_s1[POLS][SYMBOLS][TERMS];
  product_t product_ir_s1[POLS][SYMBOLS][TERMS];

  always_ff @(posedge clk) begin
    for (int o = 0; o < POLS; o++) begin
      for (int i = 0; i < SYMBOLS; i++) begin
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

  // --------------------------------------------------------------------------
  // Adder tree, two levels per stage
  // --------------------------------------------------------------------------
  sum_t re_s2[POLS][SYMBOLS] [GROUPS_S2];
  sum_t im_s2[POLS][SYMBOLS] [GROUPS_S2];
  sum_t re_s3[POLS][SYMBOLS] [GROUPS_S3];
  sum_t im_s3[POLS][SYMBOLS] [GROUPS_S3];
  sum_t re_s4[POLS][SYMBOLS];
  sum_t im_s4[POLS][SYMBOLS];

  always_ff @(posedge clk) begin
    for (int o = 0; o < POLS; o++) begin
      for (int i = 0; i < SYMBOLS; i++) begin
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
      for (int i = 0; i < SYMBOLS; i++) begin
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
      for (int i = 0; i < SYMBOLS; i++) begin
        re_s4[o][i] <= re_s3[o][i][0] + re_s3[o][i][1] + re_s3[o][i][2] + re_s3[o][i][3];
        im_s4[o][i] <= im_s3[o][i][0] + im_s3[o][i][1] + im_s3[o][i][2] + im_s3[o][i][3];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Rounding to the symbol scale
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int i = 0; i < SYMBOLS; i++) begin
      out_x[i].re <= round_sample(re_s4[0][i]);
      out_x[i].im <= round_sample(im_s4[0][i]);
      out_y[i].re <= round_sample(re_s4[1][i]);
      out_y[i].im <= round_sample(im_s4[1][i]);
    end
  end

endmodule
