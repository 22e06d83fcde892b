// ============================================================================
// bmj_tb.sv
// Top-level testbench of bmj_cde_top
// ============================================================================

module bmj_tb;
  timeunit 1ps; timeprecision 1ps;
  import bmj_pkg::*;
  import bmj_tb_pkg::*;

  parameter int FFT_POINTS = SMALL_FFT_POINTS;

  localparam int NUM_CHANNELS = (FFT_POINTS == LARGE_FFT_POINTS) ? LARGE_NUM_CHANNELS : SMALL_NUM_CHANNELS;
  localparam int DISP_MAX = (FFT_POINTS == LARGE_FFT_POINTS) ? LARGE_DISP_MAX : SMALL_DISP_MAX;
  localparam int LATENCY = bmj_build_pkg::latency(FFT_POINTS);

  // --------------------------------------------------------------------------
  // Clock, interfaces, design
  // --------------------------------------------------------------------------
  logic clk;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD_PS / 2) clk = ~clk;
  end

  bmj_tb_port_if port_if (.clk(clk));
  bmj_tb_apb_if apb_if (.clk(clk));

  soft_t [NUM_CHANNELS-1:0][SYMS-1:0] fec_x;
  soft_t [NUM_CHANNELS-1:0][SYMS-1:0] fec_y;
  logic  [NUM_CHANNELS-1:0]           fec_frame_valid;
  logic  [NUM_CHANNELS-1:0][    15:0] synth_word;
  logic  [NUM_CHANNELS-1:0][SYMS-1:0] fec_pilot_x;
  logic  [NUM_CHANNELS-1:0][SYMS-1:0] fec_pilot_y;
  logic  [NUM_CHANNELS-1:0][SYMS-1:0] fec_pilot_start_x;
  logic  [NUM_CHANNELS-1:0][SYMS-1:0] fec_pilot_start_y;

  bmj_cde_top #(
      .FFT_POINTS  (FFT_POINTS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .DISP_MAX    (DISP_MAX)
  ) u_dut (
      .clk              (clk),
      .rst_n            (port_if.rst_n),
      .ch_rst_n         (port_if.ch_rst_n[NUM_CHANNELS-1:0]),
      .adc_data         (port_if.adc_data[NUM_CHANNELS-1:0]),
      .adc_valid        (port_if.adc_valid[NUM_CHANNELS-1:0]),
      .fec_x            (fec_x),
      .fec_y            (fec_y),
      .fec_frame_valid  (fec_frame_valid),
      .fec_pilot_x      (fec_pilot_x),
      .fec_pilot_y      (fec_pilot_y),
      .fec_pilot_start_x(fec_pilot_start_x),
      .fec_pilot_start_y(fec_pilot_start_y),
      .synth_word       (synth_word),
      .psel             (apb_if.psel),
      .penable          (apb_if.penable),
      .pwrite           (apb_if.pwrite),
      .paddr            (apb_if.paddr),
      .pwdata           (apb_if.pwdata),
      .pstrb            (apb_if.pstrb),
      .pprot            (apb_if.pprot),
      .prdata           (apb_if.prdata),
      .pready           (apb_if.pready),
      .pslverr          (apb_if.pslverr),
      .irq              (port_if.irq)
  );

  // Channels absent from the build read as idle
  always_comb begin
    port_if.fec_x                               = '0;
    port_if.fec_y                               = '0;
    port_if.fec_frame_valid                     = '0;
    port_if.synth_word                          = '0;
    port_if.fec_pilot_x                         = '0;
    port_if.fec_pilot_y                         = '0;
    port_if.fec_pilot_start_x                   = '0;
    port_if.fec_pilot_start_y                   = '0;
    port_if.fec_x[NUM_CHANNELS-1:0]             = fec_x;
    port_if.fec_y[NUM_CHANNELS-1:0]             = fec_y;
    port_if.fec_frame_valid[NUM_CHANNELS-1:0]   = fec_frame_valid;
    port_if.synth_word[NUM_CHANNELS-1:0]        = synth_word;
    port_if.fec_pilot_x[NUM_CHANNELS-1:0]       = fec_pilot_x;
    port_if.fec_pilot_y[NUM_CHANNELS-1:0]       = fec_pilot_y;
    port_if.fec_pilot_start_x[NUM_CHANNELS-1:0] = fec_pilot_start_x;
    port_if.fec_pilot_start_y[NUM_CHANNELS-1:0] = fec_pilot_start_y;
  end

  // --------------------------------------------------------------------------
  // Assertions from the first reset on
  // --------------------------------------------------------------------------
  // Flops start in a random state, and the reset reaches the channels only
  // through synchronizer flops, so the bound checkers start after four edges
  // of reset
  initial begin
    $assertoff;
    wait (port_if.rst_n === 1'b0);
    repeat (4) @(posedge clk);
    $asserton;
  end

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  initial begin
    bmj_tb_cfg  cfg;
    bmj_tb_env  env;
    bmj_tb_test test;
    int         timeout_clocks;

    // Inputs are driven from time zero, before the first edge. The reset
    // falls after time zero so that asynchronous resets see an edge.
    port_if.rst_n     = 1'b1;
    port_if.ch_rst_n  = '0;
    port_if.adc_data  = '0;
    port_if.adc_valid = '0;
    apb_if.psel       = 1'b0;
    apb_if.penable    = 1'b0;
    apb_if.pwrite     = 1'b0;
    apb_if.paddr      = '0;
    apb_if.pwdata     = '0;
    apb_if.pstrb      = '0;
    apb_if.pprot      = '0;
    #(CLK_PERIOD_PS / 20);
    port_if.rst_n = 1'b0;

    cfg = new(FFT_POINTS, LATENCY);
    cfg.read_plusargs();
    timeout_clocks = 400000;
    void'($value$plusargs("TIMEOUT_CLOCKS=%d", timeout_clocks));
    tb_info($sformatf(
            "test %s, seed %0d, %0d points, %0d channels, latency %0d",
            cfg.test_name,
            cfg.seed,
            cfg.fft_points,
            cfg.num_channels,
            cfg.latency
            ));
    env  = new(cfg, port_if, apb_if);
    test = create_test(cfg.test_name, env);
    if (test == null) test = create_cover_test(cfg.test_name, env);
    if (test == null) test = create_est_test(cfg.test_name, env);
    if (test == null) test = create_review_test(cfg.test_name, env);
    if (test == null) test = create_gaps_test(cfg.test_name, env);
    if (test == null) test = create_dbp_test(cfg.test_name, env);
    if (test == null) test = create_pilot_test(cfg.test_name, env);
    if (test == null) begin
      tb_error($sformatf("no test named %s", cfg.test_name));
    end else begin
      fork
        test.run();
        begin
          repeat (timeout_clocks) @(posedge clk);
          tb_error($sformatf("time-out after %0d clocks", timeout_clocks));
        end
      join_any
      disable fork;
      env.report();
    end
    if (error_count == 0) begin
      $display("TEST %s PASSED (seed %0d)", cfg.test_name, cfg.seed);
      $display("1 passed, 0 failed");
      $finish;
    end else begin
      $display("TEST %s FAILED with %0d errors (seed %0d)", cfg.test_name, error_count, cfg.seed);
      $display("0 passed, 1 failed");
      $fatal(1, "test failed");
    end
  end

endmodule
