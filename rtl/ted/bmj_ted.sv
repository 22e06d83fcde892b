// ============================================================================
// bmj_ted.sv
// Godard timing-error detector with loop filter
// ============================================================================

module bmj_ted
  import bmj_pkg::*;
#(
    parameter int POINTS = 1024,
    parameter int BIN_LANES = FFT_LANES
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // Only the timing fields of the configuration are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  ch_cfg_t                     cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        in_valid,
    input  logic                        in_first,
    input  cpx_t        [BIN_LANES-1:0] in_x,
    input  cpx_t        [BIN_LANES-1:0] in_y,
    output logic signed [     MU_W-1:0] out_mu,
    output logic        [  SYNTH_W-1:0] out_synth_word,
    output logic signed [  PHASE_W-1:0] out_tau
);

  localparam int BLOCK_CLOCKS = POINTS / FFT_LANES;
  localparam int CORR_W = 2 * SAMPLE_W + 2 + $clog2(BIN_LANES / 2);
  localparam int AVG_MAX_LOG2 = 15;
  localparam int BLOCK_W = CORR_W + ((BLOCK_CLOCKS > 1) ? $clog2(BLOCK_CLOCKS) : 0);
  localparam int ACC_W = BLOCK_W + AVG_MAX_LOG2;
  localparam int AVG_W = 4;
  localparam int MU_SHIFT = PHASE_W - 1 - MU_FRAC;
  localparam int MU_MAX = (1 << (MU_W - 1)) - 1;

  // --------------------------------------------------------------------------
  // Correlation of each clock word
  // --------------------------------------------------------------------------
  logic signed [CORR_W-1:0] corr_re;
  logic signed [CORR_W-1:0] corr_im;
  logic                     corr_valid;
  logic                     corr_first;
  logic                     corr_last;
  logic        [ AVG_W-1:0] corr_avg_log2;

  bmj_ted_corr #(
      .POINTS(POINTS),
      .BIN_LANES(BIN_LANES),
      .TAG_W(AVG_W),
      .SUM_W(CORR_W)
  ) u_corr (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg_window(cfg.ted_window),
      .in_valid  (in_valid),
      .in_first  (in_first),
      .in_tag    (cfg.ted_avg_log2),
      .in_x      (in_x),
      .in_y      (in_y),
      .out_re    (corr_re),
      .out_im    (corr_im),
      .out_valid (corr_valid),
      .out_first (corr_first),
      .out_last  (corr_last),
      .out_tag   (corr_avg_log2)
  );

  // --------------------------------------------------------------------------
  // Block sum, kept only when every word of the block was valid
  // --------------------------------------------------------------------------
  logic signed [BLOCK_W-1:0] block_re_q;
  logic signed [BLOCK_W-1:0] block_im_q;
  logic                      block_ok_q;
  logic                      block_done_q;
  logic        [  AVG_W-1:0] block_avg_log2_q;

  always_ff @(posedge clk) begin
    if (corr_first) begin
      block_re_q <= BLOCK_W'(corr_re);
      block_im_q <= BLOCK_W'(corr_im);
    end else begin
      block_re_q <= block_re_q + BLOCK_W'(corr_re);
      block_im_q <= block_im_q + BLOCK_W'(corr_im);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_ok_q       <= 1'b0;
      block_done_q     <= 1'b0;
      block_avg_log2_q <= '0;
    end else begin
      block_ok_q       <= corr_first ? corr_valid : (block_ok_q && corr_valid);
      block_done_q     <= corr_last;
      block_avg_log2_q <= corr_avg_log2;
    end
  end

  // --------------------------------------------------------------------------
  // Average over 2^avg_log2 valid blocks
  // --------------------------------------------------------------------------
  logic signed [       ACC_W-1:0] avg_re_q;
  logic signed [       ACC_W-1:0] avg_im_q;
  logic        [AVG_MAX_LOG2-1:0] avg_count_q;
  logic signed [       ACC_W-1:0] avg_re_next;
  logic signed [       ACC_W-1:0] avg_im_next;
  logic                           avg_take;
  logic                           avg_dump;
  logic signed [       ACC_W-1:0] dump_re_q;
  logic signed [       ACC_W-1:0] dump_im_q;
  logic                           dump_valid_q;

  assign avg_take    = block_done_q && block_ok_q;
  assign avg_dump    = avg_count_q >= AVG_MAX_LOG2'((1 << block_avg_log2_q) - 1);
  assign avg_re_next = ((avg_count_q == '0) ? '0 : avg_re_q) + ACC_W'(block_re_q);
  assign avg_im_next = ((avg_count_q == '0) ? '0 : avg_im_q) + ACC_W'(block_im_q);

  always_ff @(posedge clk) begin
    if (avg_take) begin
      avg_re_q  <= avg_re_next;
      avg_im_q  <= avg_im_next;
      dump_re_q <= avg_re_next;
      dump_im_q <= avg_im_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avg_count_q  <= '0;
      dump_valid_q <= 1'b0;
    end else begin
      dump_valid_q <= avg_take && avg_dump;
      if (avg_take) begin
        avg_count_q <= avg_dump ? '0 : avg_count_q + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Angle of the average, tau in 2^15 per sample
  // --------------------------------------------------------------------------
  logic                      angle_valid;
  logic signed [PHASE_W-1:0] angle;

  bmj_cordic_vec #(
      .IN_W         (ACC_W),
      .ANGLE_W      (PHASE_W),
      .ITERATIONS   (17),
      .GUARD_W      (0),
      .ANGLE_GUARD_W(4)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dump_valid_q),
      .in_re    (dump_re_q),
      .in_im    (dump_im_q),
      .out_valid(angle_valid),
      .out_angle(angle)
  );

  // --------------------------------------------------------------------------
  // Feed-forward delay, mu = -tau, applied from the next block boundary
  // --------------------------------------------------------------------------
  logic signed [PHASE_W:0] mu_wide;
  logic signed [ MU_W-1:0] mu_pending_q;

  // Rounding and negation in one sum, -((tau + 8) >> 4) = (~tau + 8) >> 4
  localparam logic signed [PHASE_W:0] MU_ROUND = (PHASE_W + 1)'(1 << (MU_SHIFT - 1));

  assign mu_wide = ((PHASE_W + 1)'(~angle) + MU_ROUND) >>> MU_SHIFT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_tau      <= '0;
      mu_pending_q <= '0;
    end else if (angle_valid) begin
      out_tau      <= angle;
      mu_pending_q <= (mu_wide > (PHASE_W + 1)'(MU_MAX)) ? MU_W'(MU_MAX) : MU_W'(mu_wide);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_mu <= '0;
    end else if (in_first) begin
      out_mu <= cfg.ted_ff_en ? mu_pending_q : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Synthesizer loop
  // --------------------------------------------------------------------------
  bmj_ted_loop u_loop (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_loop_en (cfg.ted_loop_en),
      .cfg_kp_shift(cfg.ted_kp_shift),
      .cfg_ki_shift(cfg.ted_ki_shift),
      .in_valid    (angle_valid),
      .in_tau      (angle),
      .out_word    (out_synth_word)
  );

endmodule
