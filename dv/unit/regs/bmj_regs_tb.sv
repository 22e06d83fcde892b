// ============================================================================
// bmj_regs_tb.sv
// Register block unit testbench
// ============================================================================

`timescale 1ns / 100ps

module bmj_regs_tb;

  import bmj_regs_tb_pkg::*;

  logic clk;
  tb_pilot_tests env;

  bmj_regs_tb_if #(.NUM_CHANNELS(NC)) tb_if (.clk(clk));

  // ----------------------------------------------------------------------------
  // Design under test
  // ----------------------------------------------------------------------------
  // One signal stands for both last stages of the reset synchronizer
  bmj_apb_regs #(
      .NUM_CHANNELS(NC),
      .FFT_POINTS  (FFT_POINTS),
      .DISP_MAX    (DISP_MAX),
      .LATENCY     (TB_LATENCY)
  ) u_dut (
      .clk           (clk),
      .rst_n         (tb_if.rst_n),
      .sync_released (tb_if.rst_n),
      .psel          (tb_if.psel),
      .penable       (tb_if.penable),
      .pwrite        (tb_if.pwrite),
      .paddr         (tb_if.paddr),
      .pwdata        (tb_if.pwdata),
      .pstrb         (tb_if.pstrb),
      .pprot         (tb_if.pprot),
      .prdata        (tb_if.prdata),
      .pready        (tb_if.pready),
      .pslverr       (tb_if.pslverr),
      .irq           (tb_if.irq),
      .ch_in_reset   (tb_if.ch_in_reset),
      .ch_boundary   (tb_if.ch_boundary),
      .ch_soft_reset (tb_if.ch_soft_reset),
      .ch_cfg        (tb_if.ch_cfg),
      .ch_apply      (tb_if.ch_apply),
      .ch_disp       (tb_if.ch_disp),
      .ch_mimo_reinit(tb_if.ch_mimo_reinit),
      .ch_sweep_start(tb_if.ch_sweep_start),
      .ch_evt        (tb_if.ch_evt),
      .ch_stat       (tb_if.ch_stat)
  );

  // ----------------------------------------------------------------------------
  // Clock
  // ----------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = !clk;
  end

  // ----------------------------------------------------------------------------
  // Counter preload, a hook of this testbench only
  // ----------------------------------------------------------------------------
  logic [31:0] preload_value;

  for (genvar c = 0; c < NC; c++) begin : g_preload
    for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_counter
      always @(posedge clk) begin
        if (env != null && env.preload_request && env.preload_channel == c) begin
          #3;
          preload_value = env.preload_value;
          force u_dut.g_page[c].u_page.g_counter[i].u_counter.count_count_q = preload_value;
          #1;
          release u_dut.g_page[c].u_page.g_counter[i].u_counter.count_count_q;
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Test sequence
  // ----------------------------------------------------------------------------
  initial begin
    longint unsigned seed;
    int operations;
    longint burst;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", operations)) operations = 3000;
    if (!$value$plusargs("burst=%d", burst)) burst = 2000;

    tb_if.rst_n       = 1'b0;
    tb_if.psel        = 1'b0;
    tb_if.penable     = 1'b0;
    tb_if.pwrite      = 1'b0;
    tb_if.paddr       = '0;
    tb_if.pwdata      = '0;
    tb_if.pstrb       = '0;
    tb_if.pprot       = '0;
    tb_if.ch_in_reset = '1;
    tb_if.ch_boundary = '0;
    tb_if.ch_evt      = '0;
    tb_if.ch_stat     = '0;

    env               = new(tb_if, seed);
    env.burst_clocks  = burst;
    $display("register block test: %0d channels, %0d points, seed %0d", NC, FFT_POINTS, seed);

    fork
      env.run_agents();
      env.run_monitor();
    join_none

    @(posedge clk);
    #2;
    env.global_reset(4);
    env.idle(2);

    env.test_reset_values();
    env.test_access_types();
    env.test_unmapped();
    env.test_zero_strobe_writes();
    env.test_channel_reset_errors(1'b0);
    env.test_channel_reset_errors(1'b1);
    env.test_first_clock_after_channel_reset();
    env.test_first_clock_after_global_reset();
    for (int p = 0; p < 2; p++) begin
      env.period = (p == 0) ? 1 : BLOCK_CLOCKS;
      env.idle(8);
      env.test_commit_phases();
      env.test_shadow_after_commit();
      env.test_commit_into_reset();
      env.test_apply_with_commit();
      env.test_command_before_reset();
      env.test_transfer_across_global_reset();
    end
    env.test_snapshot_events();
    env.test_snapshot_every_counter();
    env.test_irq();
    env.test_irq_clear_meets_events();
    env.test_irq_over_channel_reset();
    env.test_dbp_registers();
    env.test_irq2();
    env.test_dbp_sats();
    env.test_pilot_registers();
    for (int p = 0; p < 2; p++) begin
      env.period = (p == 0) ? 1 : BLOCK_CLOCKS;
      env.idle(8);
      env.test_dbp_commit();
    end
    env.test_apply();
    env.test_estimator();
    env.test_estimator_saturation();
    env.test_saturation_preload();
    env.test_saturation_burst();
    for (int p = 0; p < 2; p++) begin
      env.period = (p == 0) ? 1 : BLOCK_CLOCKS;
      env.idle(8);
      env.random_sequence(operations / 2);
    end

    $display(
        "register block test: %0d checks, %0d transfers, %0d error responses, %0d hold clocks",
        env.model.checks, env.model.completions, env.model.error_responses, env.model.hold_clocks);
    $display("register block test: %0d commits, %0d live at a boundary, %0d live at reset entry",
             env.model.commits, env.model.live_at_boundary, env.model.live_at_reset);
    $display("register block test: %0d snapshots on an event clock, %0d clears against an event",
             env.model.snapshot_meets_event, env.model.clear_meets_event);
    if (env.model.hold_clocks == 0 && BLOCK_CLOCKS > 1) env.check(0, "no COMMIT was held");
    if (env.model.live_at_reset == 0) env.check(0, "no pending set met a reset");
    if (env.model.snapshot_meets_event == 0) env.check(0, "no SNAPSHOT met an event");
    if (env.model.clear_meets_event == 0) env.check(0, "no status clear met an event");
    if (env.model.clear2_meets_event == 0) env.check(0, "no IRQ2_STATUS clear met an event");
    $display("register block test: %0d checks of backpropagation registers and IRQ2",
             env.dbp_checks);
    $display("register block test: %0d checks of requests that meet", env.meet_checks);
    $display("register block test: %0d checks of pilot registers and events", env.pilot_checks);
    $display("register block test: %0d sweep starts, %0d START_ERROR clears against an error",
             env.model.sweep_starts, env.model.est_clear_meets_error);
    if (env.model.est_clear_meets_error == 0) env.check(0, "no START_ERROR clear met an error");
    if (env.model.errors != 0 || env.test_errors != 0) begin
      $fatal(1, "register block test FAILED: %0d model errors, %0d test errors", env.model.errors,
             env.test_errors);
    end
    $display("register block test PASSED");
    $finish;
  end

endmodule
