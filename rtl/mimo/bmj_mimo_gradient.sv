// ============================================================================
// bmj_mimo_gradient.sv
// Gradient products and accumulation over an update period
// ============================================================================

module bmj_mimo_gradient
  import bmj_pkg::*;
  import bmj_mimo_pkg::*;
#(
    parameter int UPDATE_SYMBOLS = GRAD_SYMS
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      in_clear,
    input  grad_tag_t                                 in_tag,
    input  cpx_t       [UPDATE_SYMBOLS-1:0]           in_error_x,
    input  cpx_t       [UPDATE_SYMBOLS-1:0]           in_error_y,
    input  cpx_t       [UPDATE_SYMBOLS-1:0][TAPS-1:0] in_window_x,
    input  cpx_t       [UPDATE_SYMBOLS-1:0][TAPS-1:0] in_window_y,
    output logic                                      out_update,
    output grad_tag_t                                 out_tag,
    output grad_bank_t                                out_sum
);

  localparam int STAGES = 4;
  localparam int PAIRS = (UPDATE_SYMBOLS + 1) / 2;  // symbol pairs, at most two

  if (PAIRS > 2) begin : g_too_many_pairs
    $error("bmj_mimo_gradient: %0d symbols need more than one word-sum level", UPDATE_SYMBOLS);
  end

  typedef logic signed [PROD_W-1:0] product_t;
  typedef logic signed [GRAD_ACC_W-1:0] acc_t;

  // --------------------------------------------------------------------------
  // Tags
  // --------------------------------------------------------------------------
  grad_tag_t [STAGES-1:0] tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else if (in_clear) begin
      tag_q <= '0;
    end else begin
      tag_q[0] <= in_tag;
      for (int s = 1; s < STAGES; s++) begin
        tag_q[s] <= tag_q[s-1];
      end
    end
  end

  // Accumulate and clear selects, one copy per path and tap. The copies are
  // kept, or synthesis merges them into one select of 4,800 loads.
  (* keep *)logic [PATHS-1:0][TAPS-1:0] period_accumulate_q;
  (* keep *)logic [PATHS-1:0][TAPS-1:0] period_fresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_accumulate_q <= '0;
      period_fresh_q      <= '1;
    end else if (in_clear) begin
      period_accumulate_q <= '0;
      period_fresh_q      <= '1;
    end else begin
      for (int path = 0; path < PATHS; path++) begin
        for (int k = 0; k < TAPS; k++) begin
          period_accumulate_q[path][k] <= tag_q[STAGES-3].valid;
          if (period_accumulate_q[path][k]) begin
            period_fresh_q[path][k] <= tag_q[STAGES-2].last;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Products e * conj(x)
  // --------------------------------------------------------------------------
  product_t product_rr_s1[PATHS][TAPS][UPDATE_SYMBOLS];
  product_t product_ii_s1[PATHS][TAPS][UPDATE_SYMBOLS];
  product_t product_ir_s1[PATHS][TAPS][UPDATE_SYMBOLS];
  product_t product_ri_s1[PATHS][TAPS][UPDATE_SYMBOLS];

  cpx_t error_s0[PATHS][UPDATE_SYMBOLS];
  cpx_t sample_s0[PATHS][TAPS][UPDATE_SYMBOLS];

  always_comb begin
    for (int path = 0; path < PATHS; path++) begin
      for (int g = 0; g < UPDATE_SYMBOLS; g++) begin
        error_s0[path][g] = (path < POLS) ? in_error_x[g] : in_error_y[g];
        for (int k = 0; k < TAPS; k++) begin
          sample_s0[path][k][g] = (path % POLS == 0) ? in_window_x[g][k] : in_window_y[g][k];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int path = 0; path < PATHS; path++) begin
      for (int k = 0; k < TAPS; k++) begin
        for (int g = 0; g < UPDATE_SYMBOLS; g++) begin
          product_rr_s1[path][k][g] <= error_s0[path][g].re * sample_s0[path][k][g].re;
          product_ii_s1[path][k][g] <= error_s0[path][g].im * sample_s0[path][k][g].im;
          product_ir_s1[path][k][g] <= error_s0[path][g].im * sample_s0[path][k][g].re;
          product_ri_s1[path][k][g] <= error_s0[path][g].re * sample_s0[path][k][g].im;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sum over the gradient symbols of a word, by pairs
  // --------------------------------------------------------------------------
  acc_t part_re_s2[PATHS][TAPS][PAIRS];
  acc_t part_im_s2[PATHS][TAPS][PAIRS];

  // Terms of each pair, zero past the last symbol
  acc_t pair_rr_s1[PATHS][TAPS][2 * PAIRS];
  acc_t pair_ii_s1[PATHS][TAPS][2 * PAIRS];
  acc_t pair_ir_s1[PATHS][TAPS][2 * PAIRS];
  acc_t pair_ri_s1[PATHS][TAPS][2 * PAIRS];

  always_comb begin
    for (int path = 0; path < PATHS; path++) begin
      for (int k = 0; k < TAPS; k++) begin
        for (int n = 0; n < 2 * PAIRS; n++) begin
          pair_rr_s1[path][k][n] = '0;
          pair_ii_s1[path][k][n] = '0;
          pair_ir_s1[path][k][n] = '0;
          pair_ri_s1[path][k][n] = '0;
        end
        for (int g = 0; g < UPDATE_SYMBOLS; g++) begin
          pair_rr_s1[path][k][g] = acc_t'(product_rr_s1[path][k][g]);
          pair_ii_s1[path][k][g] = acc_t'(product_ii_s1[path][k][g]);
          pair_ir_s1[path][k][g] = acc_t'(product_ir_s1[path][k][g]);
          pair_ri_s1[path][k][g] = acc_t'(product_ri_s1[path][k][g]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int path = 0; path < PATHS; path++) begin
      for (int k = 0; k < TAPS; k++) begin
        for (int h = 0; h < PAIRS; h++) begin
          part_re_s2[path][k][h] <= pair_rr_s1[path][k][2*h] + pair_ii_s1[path][k][2*h]
              + pair_rr_s1[path][k][2*h+1] + pair_ii_s1[path][k][2*h+1];
          part_im_s2[path][k][h] <= pair_ir_s1[path][k][2*h] - pair_ri_s1[path][k][2*h]
              + pair_ir_s1[path][k][2*h+1] - pair_ri_s1[path][k][2*h+1];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Word sum
  // --------------------------------------------------------------------------
  acc_t last_re_s2[PATHS][TAPS];
  acc_t last_im_s2[PATHS][TAPS];
  acc_t word_re_s3[PATHS][TAPS];
  acc_t word_im_s3[PATHS][TAPS];

  always_comb begin
    for (int path = 0; path < PATHS; path++) begin
      for (int k = 0; k < TAPS; k++) begin
        last_re_s2[path][k] = (PAIRS > 1) ? part_re_s2[path][k][PAIRS-1] : '0;
        last_im_s2[path][k] = (PAIRS > 1) ? part_im_s2[path][k][PAIRS-1] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int path = 0; path < PATHS; path++) begin
      for (int k = 0; k < TAPS; k++) begin
        word_re_s3[path][k] <= part_re_s2[path][k][0] + last_re_s2[path][k];
        word_im_s3[path][k] <= part_im_s2[path][k][0] + last_im_s2[path][k];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Period accumulator
  // --------------------------------------------------------------------------
  // The first word of a period is chosen after the adder, so the clear select
  // does not sit in front of the carry chain
  always_ff @(posedge clk) begin
    for (int path = 0; path < PATHS; path++) begin
      for (int k = 0; k < TAPS; k++) begin
        if (period_accumulate_q[path][k]) begin
          out_sum[path][k].re <= period_fresh_q[path][k] ? word_re_s3[path][k]
              : out_sum[path][k].re + word_re_s3[path][k];
          out_sum[path][k].im <= period_fresh_q[path][k] ? word_im_s3[path][k]
              : out_sum[path][k].im + word_im_s3[path][k];
        end
      end
    end
  end

  assign out_tag    = tag_q[STAGES-1];
  assign out_update = tag_q[STAGES-1].valid && tag_q[STAGES-1].last;

endmodule
