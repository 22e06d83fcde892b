// ============================================================================
// tb_ted.sv
// Timing-error detector unit testbench, open and closed loop
// ============================================================================

module tb_ted;

  import bmj_pkg::*;

  parameter int POINTS = 1024;

  localparam int LOG2_POINTS = $clog2(POINTS);
  localparam int BLOCK_CLOCKS = POINTS / FFT_LANES;
  localparam real TWO_PI = 6.283185307179586;
  localparam int HISTORY = 64;

  logic                      clk;
  logic                      rst_n;
  ch_cfg_t                   cfg;
  logic                      in_valid;
  logic                      in_first;
  cpx_t        [      255:0] in_x;
  cpx_t        [      255:0] in_y;
  logic signed [   MU_W-1:0] out_mu;
  logic        [SYNTH_W-1:0] out_synth_word;
  logic signed [PHASE_W-1:0] out_tau;

  bmj_ted #(
      .POINTS(POINTS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .in_valid      (in_valid),
      .in_first      (in_first),
      .in_x          (in_x),
      .in_y          (in_y),
      .out_mu        (out_mu),
      .out_synth_word(out_synth_word),
      .out_tau       (out_tau)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic set_ctrl(input logic [31:0] ctrl);
    cfg.ted_window   = ctrl[7:0];
    cfg.ted_avg_log2 = ctrl[11:8];
    cfg.ted_kp_shift = ctrl[15:12];
    cfg.ted_ki_shift = ctrl[19:16];
    cfg.ted_ff_en    = ctrl[24];
    cfg.ted_loop_en  = ctrl[25];
  endtask

  // The reset falls after time zero, so the asynchronous reset sees an edge
  task automatic reset_dut();
    rst_n = 1'b1;
    #1;
    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_first = 1'b0;
    in_x     = '0;
    in_y     = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Open loop: one line per clock word
  // --------------------------------------------------------------------------
  task automatic run_open(input string dir);
    int           in_file;
    int           out_file;
    int           code;
    int           valid;
    int           first;
    logic [ 31:0] ctrl;
    cpx_t [255:0] word_x;
    cpx_t [255:0] word_y;

    in_file  = $fopen({dir, "/ted_in.txt"}, "r");
    out_file = $fopen({dir, "/ted_open_out.txt"}, "w");
    if (in_file == 0 || out_file == 0) $fatal(1, "cannot open the open-loop files");
    reset_dut();
    while (!$feof(
        in_file
    )) begin
      code = $fscanf(in_file, "%d %d %h %h %h\n", valid, first, ctrl, word_x, word_y);
      if (code != 5) break;
      @(negedge clk);
      in_valid = valid[0];
      in_first = first[0];
      in_x     = word_x;
      in_y     = word_y;
      set_ctrl(ctrl);
      $fwrite(out_file, "%0d %0d %0d %0d\n", in_first, out_mu, out_tau, out_synth_word);
    end
    $fclose(in_file);
    $fclose(out_file);
  endtask

  // --------------------------------------------------------------------------
  // Closed loop: sampling phase from a clock model driven by the word
  // --------------------------------------------------------------------------
  real base_re_x[][POINTS];
  real base_im_x[][POINTS];
  real base_re_y[][POINTS];
  real base_im_y[][POINTS];

  function automatic int round_sat(input real value);
    real r;
    r = (value >= 0.0) ? value + 0.5 : value - 0.5;
    if (r > 32767.0) return 32767;
    if (r < -32768.0) return -32768;
    return int'($rtoi(r));
  endfunction

  task automatic run_closed(input string dir);
    int          base_file;
    int          out_file;
    int          code;
    int          base_blocks;
    int          blocks;
    int          upstream;
    real         drift;
    real         phi0;
    real         phi;
    logic [31:0] ctrl;
    real         phi_history [     HISTORY];
    real         rot_re      [      POINTS];
    real         rot_im      [      POINTS];
    int          bin_of      [BLOCK_CLOCKS] [FFT_LANES];
    int          rx;
    int          ix;
    int          ry;
    int          iy;

    if (!$value$plusargs("base_blocks=%d", base_blocks)) $fatal(1, "no +base_blocks");
    if (!$value$plusargs("blocks=%d", blocks)) $fatal(1, "no +blocks");
    if (!$value$plusargs("upstream=%d", upstream)) $fatal(1, "no +upstream");
    if (!$value$plusargs("drift=%f", drift)) $fatal(1, "no +drift");
    if (!$value$plusargs("phi0=%f", phi0)) $fatal(1, "no +phi0");
    if (!$value$plusargs("ctrl=%h", ctrl)) $fatal(1, "no +ctrl");
    if (upstream >= HISTORY) $fatal(1, "upstream delay too long");

    base_re_x = new[base_blocks];
    base_im_x = new[base_blocks];
    base_re_y = new[base_blocks];
    base_im_y = new[base_blocks];
    base_file = $fopen({dir, "/ted_base.txt"}, "r");
    if (base_file == 0) $fatal(1, "cannot open ted_base.txt");
    for (int b = 0; b < base_blocks; b++) begin
      for (int k = 0; k < POINTS; k++) begin
        code = $fscanf(base_file, "%d %d %d %d\n", rx, ix, ry, iy);
        if (code != 4) $fatal(1, "short base file");
        base_re_x[b][k] = real'(rx);
        base_im_x[b][k] = real'(ix);
        base_re_y[b][k] = real'(ry);
        base_im_y[b][k] = real'(iy);
      end
    end
    $fclose(base_file);

    for (int c = 0; c < BLOCK_CLOCKS; c++) begin
      for (int l = 0; l < FFT_LANES; l++) begin
        bin_of[c][l] = perm_bin(c * FFT_LANES + l, LOG2_POINTS);
      end
    end

    out_file = $fopen({dir, "/ted_closed_out.txt"}, "w");
    if (out_file == 0) $fatal(1, "cannot open ted_closed_out.txt");
    reset_dut();
    set_ctrl(ctrl);
    phi = phi0;
    for (int h = 0; h < HISTORY; h++) phi_history[h] = phi0;

    for (int b = 0; b < blocks; b++) begin
      real view;
      real step_re;
      real step_im;
      real edge_re;
      real edge_im;
      int  base;

      // The detector sees the phase the samples had upstream blocks ago
      view = phi_history[(b+HISTORY-upstream)%HISTORY];
      base = b % base_blocks;

      // exp(j 2 pi f phi) for f = k / N, then f = (k - N) / N above N/2
      step_re = $cos(TWO_PI * view / POINTS);
      step_im = $sin(TWO_PI * view / POINTS);
      edge_re = $cos(TWO_PI * view);
      edge_im = -$sin(TWO_PI * view);
      rot_re[0] = 1.0;
      rot_im[0] = 0.0;
      for (int k = 1; k < POINTS; k++) begin
        rot_re[k] = rot_re[k-1] * step_re - rot_im[k-1] * step_im;
        rot_im[k] = rot_re[k-1] * step_im + rot_im[k-1] * step_re;
      end
      for (int k = POINTS / 2; k < POINTS; k++) begin
        real re;
        re        = rot_re[k] * edge_re - rot_im[k] * edge_im;
        rot_im[k] = rot_re[k] * edge_im + rot_im[k] * edge_re;
        rot_re[k] = re;
      end

      for (int c = 0; c < BLOCK_CLOCKS; c++) begin
        @(negedge clk);
        in_valid = 1'b1;
        in_first = (c == 0);
        for (int l = 0; l < FFT_LANES; l++) begin
          int k;
          k = bin_of[c][l];
          in_x[l].re =
              16'(round_sat(base_re_x[base][k] * rot_re[k] - base_im_x[base][k] * rot_im[k]));
          in_x[l].im =
              16'(round_sat(base_re_x[base][k] * rot_im[k] + base_im_x[base][k] * rot_re[k]));
          in_y[l].re =
              16'(round_sat(base_re_y[base][k] * rot_re[k] - base_im_y[base][k] * rot_im[k]));
          in_y[l].im =
              16'(round_sat(base_re_y[base][k] * rot_im[k] + base_im_y[base][k] * rot_re[k]));
        end
        // Clock model: the word sets the sample clock rate
        phi = phi + drift - 128.0 * real'(int'(out_synth_word) - int'(SYNTH_MID)) * (2.0 ** -30);
      end
      phi_history[(b+1)%HISTORY] = phi;
      $fwrite(out_file, "%0d %.6f %0d %0d %0d\n", b, view, out_tau, out_synth_word, out_mu);
    end
    $fclose(out_file);
  endtask

  initial begin
    string dir;
    string mode;
    cfg = '0;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir");
    if (!$value$plusargs("mode=%s", mode)) $fatal(1, "no +mode");
    if (mode == "open") begin
      run_open(dir);
    end else if (mode == "closed") begin
      run_closed(dir);
    end else begin
      $fatal(1, "unknown mode %s", mode);
    end
    $display("tb_ted: %s loop done", mode);
    $finish;
  end

endmodule
