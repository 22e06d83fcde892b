// ============================================================================
// bmj_tb_tests_dbp.svh
// Backpropagation settings, saturation events and their interrupt
// ============================================================================

class bmj_tb_test_dbp extends bmj_tb_test;
  localparam int LIMIT_CHANNEL = 0;
  localparam int TOGGLE_CHANNEL = 1;
  localparam int BASE_XI = 4096;
  localparam int QUIET_MARGIN = 16;

  int base_taps[DBP_TAPS] = '{4096, 2048, 1024, 512, 256, 128, 64, 32, 16};
  int checks;

  function new(bmj_tb_env env);
    super.new(env);
  endfunction

  task body();
    settings_sweep();
    saturation_events();
    reset_events();
  endtask

  // --------------------------------------------------------------------------
  // Every tap and XI at both limits on one channel, the enable toggled on the
  // other, each setting held until its words have left the unit
  // --------------------------------------------------------------------------
  task settings_sweep();
    int taps[DBP_TAPS];
    bit en;
    traffic(0.1, 90);
    env.clocks(cfg.latency);
    en = 0;
    hold_step(LIMIT_CHANNEL, 1, BASE_XI, base_taps, en);
    for (int k = 0; k < DBP_TAPS; k++) begin
      taps    = base_taps;
      taps[k] = DBP_TAP_MOST;
      hold_step(LIMIT_CHANNEL, 1, BASE_XI, taps, en);
      taps[k] = DBP_TAP_LEAST;
      hold_step(LIMIT_CHANNEL, 1, BASE_XI, taps, en);
    end
    hold_step(LIMIT_CHANNEL, 1, DBP_XI_MOST, base_taps, en);
    hold_step(LIMIT_CHANNEL, 1, DBP_XI_LEAST, base_taps, en);
    foreach (taps[k]) taps[k] = DBP_TAP_MOST;
    hold_step(LIMIT_CHANNEL, 1, BASE_XI, taps, en);
    foreach (taps[k]) taps[k] = DBP_TAP_LEAST;
    hold_step(LIMIT_CHANNEL, 1, BASE_XI, taps, en);
    hold_step(LIMIT_CHANNEL, 0, BASE_XI, base_taps, en);
    hold_step(LIMIT_CHANNEL, 1, BASE_XI, base_taps, en);
  endtask

  // One setting on the limit channel while the other turns its unit on or off
  task hold_step(int c, bit on, int xi, int taps[DBP_TAPS], ref bit toggle_en);
    program_dbp(c, on, xi, taps);
    if (cfg.num_channels > TOGGLE_CHANNEL) begin
      toggle_en = !toggle_en;
      program_dbp(TOGGLE_CHANNEL, toggle_en, rng.range(-BASE_XI, BASE_XI), base_taps);
    end
    env.clocks(cfg.latency);
  endtask

  // --------------------------------------------------------------------------
  // Saturating blocks: counted and flagged with the unit on, not with it off
  // --------------------------------------------------------------------------
  task saturation_events();
    int            taps   [        DBP_TAPS];
    longint        cleared[NUM_CHANNELS_MAX];
    longint        taken  [NUM_CHANNELS_MAX];
    bit     [31:0] value;
    foreach (taps[k]) taps[k] = DBP_TAP_MOST;
    idle_all();
    env.apb.write(REG_IRQ_ENABLE, 32'h0);
    env.apb.write(REG_IRQ2_ENABLE, 32'h0);
    env.apb.write(REG_IRQ2_STATUS, 32'hFFFF_FFFF);
    program_dbp(0, 1, BASE_XI, taps);
    if (cfg.num_channels > 1) program_dbp(1, 0, BASE_XI, taps);
    env.clocks(4);
    snapshot_all(CMD_SNAPSHOT | CMD_CLEAR, cleared);
    expect_irq2("no traffic yet", 32'h0);

    traffic(0.2, 127);
    env.clocks(200);
    idle_all();
    snapshot_all(CMD_SNAPSHOT, taken);
    for (int c = 0; c < cfg.num_channels; c++)
      expect_sats("unit on and off", c, cleared[c], taken[c], c == 0);
    expect_irq2("after saturating traffic", 32'h1);
    expect_irq_pin("IRQ2_ENABLE clear", 0);

    if (cfg.num_channels > 1) begin
      env.apb.write(REG_IRQ2_ENABLE, 32'h100);
      env.clocks(2);
      expect_irq_pin("only the quiet channel enabled", 0);
    end
    env.apb.write(REG_IRQ2_ENABLE, 32'h1);
    env.clocks(2);
    expect_irq_pin("event enabled", 1);
    env.apb.read(REG_IRQ2_STATUS, value);
    env.apb.write(REG_IRQ2_STATUS, 32'h1);
    env.clocks(2);
    expect_irq_pin("event cleared", 0);
    expect_irq2("after the clear", 32'h0);
  endtask

  // --------------------------------------------------------------------------
  // A channel in reset flags nothing while saturating words wait at its port
  // --------------------------------------------------------------------------
  task reset_events();
    int            taps     [        DBP_TAPS];
    int            c;
    longint        released;
    longint        taken    [NUM_CHANNELS_MAX];
    bit     [31:0] expected;
    if (cfg.num_channels < 2) return;
    c = 1;
    foreach (taps[k]) taps[k] = DBP_TAP_MOST;
    program_dbp(0, 1, BASE_XI, taps);
    program_dbp(c, 1, BASE_XI, taps);
    env.apb.write(REG_IRQ2_ENABLE, 32'h0);
    env.port_vif.cb.ch_rst_n[c] <= 1'b0;
    env.coverage.reset_cg.sample(RESET_PIN, 0);
    env.clocks(20);
    env.apb.write(REG_IRQ2_STATUS, 32'hFFFF_FFFF);
    traffic(0.2, 127);
    env.clocks(cfg.latency + 60);
    expected = 32'h1;
    expect_irq2("channel 1 in reset under saturating words", expected);

    env.port_vif.cb.ch_rst_n[c] <= 1'b1;
    env.wait_out_of_reset(c);
    released = edge_now();
    env.clocks(cfg.latency + 60);
    idle_all();
    snapshot_all(CMD_SNAPSHOT, taken);
    expect_irq2("channel 1 out of reset", 32'h101);
    expect_sats("after the channel reset", c, released, taken[c], 1);
  endtask

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  task idle_all();
    for (int c = 0; c < NUM_CHANNELS_MAX; c++) env.adc[c].source = SRC_IDLE;
    env.clocks(cfg.latency + QUIET_MARGIN);
  endtask

  // SNAPSHOT of every channel, with the edge at which each completed
  task snapshot_all(bit [31:0] bits, output longint done[NUM_CHANNELS_MAX]);
    for (int c = 0; c < cfg.num_channels; c++) begin
      command(c, bits);
      done[c] = edge_now();
    end
  endtask

  // DBP_SATS against the probe's events between two snapshots, none of them
  // near either snapshot
  task expect_sats(string step, int c, longint first, longint last, bit some);
    bit              [31:0] value;
    int                     expected;
    bmj_tb_dbp_check        model;
    model    = bmj_tb_probe_hub::dbp[c];
    expected = model.events_between(first + 1, last);
    env.apb.read(ch_addr(c, CH_DBP_SATS), value);
    checks++;
    tb_info($sformatf("%s: channel %0d DBP_SATS %0d, model %0d", step, c, value, expected));
    if (model.events_between(
            first - QUIET_MARGIN, first + QUIET_MARGIN
        ) != 0 || model.events_between(
            last - QUIET_MARGIN, last + QUIET_MARGIN
        ) != 0)
      tb_error($sformatf("%s: channel %0d has saturation events next to a snapshot", step, c));
    if (some && expected == 0)
      tb_error($sformatf("%s: channel %0d made no saturating block", step, c));
    if (value != 32'(expected))
      tb_error($sformatf("%s: channel %0d DBP_SATS %0d, expected %0d", step, c, value, expected));
  endtask

  task expect_irq2(string step, bit [31:0] expected);
    bit [31:0] value;
    env.apb.read(REG_IRQ2_STATUS, value);
    checks++;
    if (value != expected)
      tb_error($sformatf("%s: IRQ2_STATUS 0x%08h, expected 0x%08h", step, value, expected));
  endtask

  task expect_irq_pin(string step, bit expected);
    checks++;
    if (env.port_vif.cb.irq !== expected)
      tb_error($sformatf("%s: irq %0b, expected %0b", step, env.port_vif.cb.irq, expected));
  endtask

  task finish();
    tb_info($sformatf("backpropagation test: %0d register and interrupt checks", checks));
    if (bmj_tb_probe_hub::dbp[LIMIT_CHANNEL].words_judged < 100)
      tb_error($sformatf(
               "channel %0d: only %0d rotated words at the nominal level",
               LIMIT_CHANNEL,
               bmj_tb_probe_hub::dbp[LIMIT_CHANNEL].words_judged
               ));
    measure_latency();
  endtask
endclass

function automatic bmj_tb_test create_dbp_test(string name, bmj_tb_env env);
  bmj_tb_test_dbp dbp;
  case (name)
    "dbp": begin
      dbp = new(env);
      return dbp;
    end
    default: return null;
  endcase
endfunction
