// ============================================================================
// bmj_ted_corr.sv
// Band-edge bin correlation of one clock word
// ============================================================================

module bmj_ted_corr
  import bmj_pkg::*;
#(
    parameter int POINTS = 1024,
    parameter int BIN_LANES = FFT_LANES,
    parameter int TAG_W = 4,
    parameter int SUM_W = 2 * SAMPLE_W + 2 + $clog2(BIN_LANES / 2)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic        [          7:0] cfg_window,
    input  logic                        in_valid,
    input  logic                        in_first,
    input  logic        [    TAG_W-1:0] in_tag,
    input  cpx_t        [BIN_LANES-1:0] in_x,
    input  cpx_t        [BIN_LANES-1:0] in_y,
    output logic signed [    SUM_W-1:0] out_re,
    output logic signed [    SUM_W-1:0] out_im,
    output logic                        out_valid,
    output logic                        out_first,
    output logic                        out_last,
    output logic        [    TAG_W-1:0] out_tag
);

  localparam int LOG2_POINTS = $clog2(POINTS);
  localparam int BLOCK_CLOCKS = POINTS / FFT_LANES;
  localparam int COUNT_W = (BLOCK_CLOCKS > 1) ? $clog2(BLOCK_CLOCKS) : 1;
  localparam int PAIRS = BIN_LANES / 2;
  localparam int BIN_W = LOG2_POINTS + 2;
  localparam int PROD_W = 2 * SAMPLE_W;
  localparam int PAIR_W = PROD_W + 2;
  localparam int CTL_W = 3 + TAG_W;

  // Lower bin of pair j at clock c of a block. A reduced BIN_LANES keeps the
  // first lanes of the full word, so the block and its bins stay those of
  // the full FFT.
  function automatic logic signed [BIN_W-1:0] pair_bin(input int clock, input int pair);
    return BIN_W'(perm_bin(clock * FFT_LANES + 2 * pair, LOG2_POINTS));
  endfunction

  // --------------------------------------------------------------------------
  // Input register and clock of block
  // --------------------------------------------------------------------------
  cpx_t [BIN_LANES-1:0] bins_x_s0;
  cpx_t [BIN_LANES-1:0] bins_y_s0;
  logic                 valid_s0;
  logic                 first_s0;
  logic [    TAG_W-1:0] tag_s0;
  logic [  COUNT_W-1:0] clock_s0;

  always_ff @(posedge clk) begin
    bins_x_s0 <= in_x;
    bins_y_s0 <= in_y;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
      first_s0 <= 1'b0;
      tag_s0   <= '0;
      clock_s0 <= '0;
    end else begin
      valid_s0 <= in_valid;
      first_s0 <= in_first;
      tag_s0   <= in_tag;
      if (in_first || (BLOCK_CLOCKS == 1)) begin
        clock_s0 <= '0;
      end else if (clock_s0 != COUNT_W'(BLOCK_CLOCKS - 1)) begin
        clock_s0 <= clock_s0 + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Window mask, bins lo to lo + window - 1 around N/4
  // --------------------------------------------------------------------------
  logic signed [    BIN_W-1:0] window_lo_q;
  logic signed [    BIN_W-1:0] window_hi_q;
  logic        [    PAIRS-1:0] pair_mask_s1;
  cpx_t        [BIN_LANES-1:0] bins_x_s1;
  cpx_t        [BIN_LANES-1:0] bins_y_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_lo_q <= '0;
      window_hi_q <= '0;
    end else begin
      window_lo_q <= BIN_W'(POINTS / 4) - BIN_W'(cfg_window[7:1]);
      window_hi_q <= BIN_W'(POINTS / 4) - BIN_W'(cfg_window[7:1]) + BIN_W'(cfg_window);
    end
  end

  logic signed [PAIRS-1:0][BIN_W-1:0] pair_bin_s0;

  always_comb begin
    for (int j = 0; j < PAIRS; j++) begin
      pair_bin_s0[j] = pair_bin(0, j);
      for (int c = 1; c < BLOCK_CLOCKS; c++) begin
        if (clock_s0 == COUNT_W'(c)) begin
          pair_bin_s0[j] = pair_bin(c, j);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < PAIRS; j++) begin
      pair_mask_s1[j] <= ($signed(pair_bin_s0[j]) >= window_lo_q) &&
          ($signed(pair_bin_s0[j]) < window_hi_q);
    end
    bins_x_s1 <= bins_x_s0;
    bins_y_s1 <= bins_y_s0;
  end

  // --------------------------------------------------------------------------
  // Products, bin k times conj(bin k + N/2)
  // --------------------------------------------------------------------------
  logic signed [PAIRS-1:0][3:0][PROD_W-1:0] prod_x_s2;
  logic signed [PAIRS-1:0][3:0][PROD_W-1:0] prod_y_s2;
  logic        [PAIRS-1:0]                  pair_mask_s2;

  always_ff @(posedge clk) begin
    for (int j = 0; j < PAIRS; j++) begin
      prod_x_s2[j][0] <= bins_x_s1[2*j].re * bins_x_s1[2*j+1].re;
      prod_x_s2[j][1] <= bins_x_s1[2*j].im * bins_x_s1[2*j+1].im;
      prod_x_s2[j][2] <= bins_x_s1[2*j].im * bins_x_s1[2*j+1].re;
      prod_x_s2[j][3] <= bins_x_s1[2*j].re * bins_x_s1[2*j+1].im;
      prod_y_s2[j][0] <= bins_y_s1[2*j].re * bins_y_s1[2*j+1].re;
      prod_y_s2[j][1] <= bins_y_s1[2*j].im * bins_y_s1[2*j+1].im;
      prod_y_s2[j][2] <= bins_y_s1[2*j].im * bins_y_s1[2*j+1].re;
      prod_y_s2[j][3] <= bins_y_s1[2*j].re * bins_y_s1[2*j+1].im;
    end
    pair_mask_s2 <= pair_mask_s1;
  end

  // --------------------------------------------------------------------------
  // Pair sums over both polarizations
  // --------------------------------------------------------------------------
  logic signed [PAIRS-1:0][PAIR_W-1:0] pair_re_s3;
  logic signed [PAIRS-1:0][PAIR_W-1:0] pair_im_s3;

  always_ff @(posedge clk) begin
    for (int j = 0; j < PAIRS; j++) begin
      if (pair_mask_s2[j]) begin
        pair_re_s3[j] <= (PAIR_W'($signed(
            prod_x_s2[j][0]
        )) + PAIR_W'($signed(
            prod_x_s2[j][1]
        ))) + (PAIR_W'($signed(
            prod_y_s2[j][0]
        )) + PAIR_W'($signed(
            prod_y_s2[j][1]
        )));
        pair_im_s3[j] <= (PAIR_W'($signed(
            prod_x_s2[j][2]
        )) - PAIR_W'($signed(
            prod_x_s2[j][3]
        ))) + (PAIR_W'($signed(
            prod_y_s2[j][2]
        )) - PAIR_W'($signed(
            prod_y_s2[j][3]
        )));
      end else begin
        pair_re_s3[j] <= '0;
        pair_im_s3[j] <= '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Control beside the products
  // --------------------------------------------------------------------------
  logic [CTL_W-1:0] ctl_s0;
  logic [CTL_W-1:0] ctl_s3;
  logic [CTL_W-1:0] ctl_tree;

  assign ctl_s0 = {valid_s0, first_s0, clock_s0 == COUNT_W'(BLOCK_CLOCKS - 1), tag_s0};

  bmj_delay_ctl #(
      .WIDTH (CTL_W),
      .STAGES(3)
  ) u_ctl_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (ctl_s0),
      .out_data(ctl_s3)
  );

  // --------------------------------------------------------------------------
  // Sum over the word
  // --------------------------------------------------------------------------
  bmj_sum_tree #(
      .TERMS(PAIRS),
      .IN_W (PAIR_W),
      .TAG_W(CTL_W)
  ) u_re_sum (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_terms(pair_re_s3),
      .in_tag  (ctl_s3),
      .out_sum (out_re),
      .out_tag (ctl_tree)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  // The real tree carries the control for both sums
  bmj_sum_tree #(
      .TERMS(PAIRS),
      .IN_W (PAIR_W),
      .TAG_W(1)
  ) u_im_sum (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_terms(pair_im_s3),
      .in_tag  (1'b0),
      .out_sum (out_im),
      .out_tag ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {out_valid, out_first, out_last, out_tag} = ctl_tree;

endmodule
