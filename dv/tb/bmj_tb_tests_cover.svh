// ============================================================================
// bmj_tb_tests_cover.svh
// Directed tests for cover points the others miss
// ============================================================================

// ----------------------------------------------------------------------------
// Resets of an idle channel, MIMO_REINIT and SWEEP_START
// ----------------------------------------------------------------------------
class bmj_tb_test_idle_reset extends bmj_tb_test;
  localparam int QUIET_CHANNEL = 0;
  localparam bit [7:0] HOLE_OFFSET = 8'h58;
  localparam int MODE_CMA = 0;
  localparam int MODE_DD = 2;
  localparam int ENTRY_CLOCKS = 8;

  function new(bmj_tb_env env);
    super.new(env);
  endfunction

  task body();
    int c;
    c = QUIET_CHANNEL;
    env.commit_check_on = 1;

    // Traffic on every other channel only
    for (int other = 0; other < cfg.num_channels; other++)
      if (other != c) env.adc[other].start_random(0.2, 90);
    env.clocks(20);

    reset_quiet(c, RESET_PIN);
    reset_quiet(c, RESET_SOFT);
    reset_quiet(c, RESET_BOTH);

    env.adc[c].start_random(0.2, 90);
    reinit_equalizer(c);
    start_sweep(c);
    env.clocks(40);
  endtask

  // --------------------------------------------------------------------------
  // Reset with no traffic on the channel
  // --------------------------------------------------------------------------
  task reset_quiet(int c, reset_kind_e kind);
    bit [31:0] value;
    env.coverage.reset_cg.sample(kind, env.adc[c].source != SRC_IDLE);
    if (kind != RESET_SOFT) env.port_vif.cb.ch_rst_n[c] <= 1'b0;
    if (kind != RESET_PIN) env.apb.write(ch_addr(c, CH_CTRL), 32'h1);
    for (int waited = 0; !env.resets.in_reset[c]; waited++) begin
      if (waited == ENTRY_CLOCKS) begin
        tb_error($sformatf("channel %0d not in reset after %0d clocks", c, waited));
        break;
      end
      env.clocks(1);
    end

    // Refused, accepted and unmapped accesses in reset
    env.apb.read(ch_addr(c, CH_STATUS), value, EXP_ERR);
    env.apb.write(ch_addr(c, CH_CMD), CMD_SNAPSHOT, 4'hF, EXP_ERR);
    env.apb.read(ch_addr(c, CH_MODE), value, EXP_OK);
    env.apb.expect_error(0, ch_addr(c, HOLE_OFFSET));
    env.apb.expect_error(1, ch_addr(c, HOLE_OFFSET), 32'(rng.next()));
    env.clocks(rng.range(4, 20));

    if (kind != RESET_SOFT) env.port_vif.cb.ch_rst_n[c] <= 1'b1;
    if (kind != RESET_PIN) env.apb.write(ch_addr(c, CH_CTRL), 32'h0);
    env.wait_out_of_reset(c);
    env.apb.read(ch_addr(c, CH_STATUS), value, EXP_OK);
    env.clocks(10);
  endtask

  // --------------------------------------------------------------------------
  // MIMO_REINIT returns the equalizer to CMA and restarts its update count
  // --------------------------------------------------------------------------
  task reinit_equalizer(int c);
    bit [31:0] status;
    bit [31:0] count_before;
    bit [31:0] count_after;
    int        mode;

    // Two updates in each blind mode, so the equalizer is decision directed soon
    env.apb.write(ch_addr(c, CH_MIMO_UPDATES), 32'h0002_0002);
    command(c, CMD_COMMIT);
    env.clocks(cfg.latency + 400);
    env.apb.read(ch_addr(c, CH_STATUS), status);
    env.apb.read(ch_addr(c, CH_MIMO_COUNT), count_before);
    mode = int'(status[5:4]);
    if (mode != MODE_DD || count_before[15:0] < 5)
      tb_error($sformatf(
               "channel %0d: equalizer mode %0d after %0d updates, decision directed expected",
               c,
               mode,
               count_before[15:0]
               ));

    // The equalizer shows the reinit 14 clocks after it acts, and needs two
    // periods of 16 words before it can leave CMA again
    command(c, CMD_MIMO_REINIT);
    env.clocks(20);
    env.apb.read(ch_addr(c, CH_STATUS), status);
    env.apb.read(ch_addr(c, CH_MIMO_COUNT), count_after);
    mode = int'(status[5:4]);
    if (mode != MODE_CMA)
      tb_error($sformatf("channel %0d: equalizer mode %0d after MIMO_REINIT", c, mode));
    if (count_after[15:0] >= count_before[15:0])
      tb_error($sformatf(
               "channel %0d: MIMO_COUNT %0d after MIMO_REINIT, %0d before",
               c,
               count_after[15:0],
               count_before[15:0]
               ));
  endtask

  // --------------------------------------------------------------------------
  // SWEEP_START, a second start while busy, then a channel reset drops it
  // --------------------------------------------------------------------------
  task start_sweep(int c);
    bit [31:0] value;
    command(c, CMD_SWEEP_START);
    env.clocks(4);
    env.apb.read(ch_addr(c, CH_EST_STATUS), value);
    if (value[1:0] != 2'b01)
      tb_error($sformatf("channel %0d: EST_STATUS 0x%0h after SWEEP_START", c, value));

    command(c, CMD_SWEEP_START);
    env.clocks(2);
    env.apb.read(ch_addr(c, CH_EST_STATUS), value);
    if (value[1:0] != 2'b11)
      tb_error($sformatf("channel %0d: EST_STATUS 0x%0h after a second SWEEP_START", c, value));

    env.apb.write(ch_addr(c, CH_EST_STATUS), 32'h2);
    env.apb.read(ch_addr(c, CH_EST_STATUS), value);
    if (value[1:0] != 2'b01)
      tb_error($sformatf("channel %0d: EST_STATUS 0x%0h after clearing START_ERROR", c, value));

    env.coverage.reset_cg.sample(RESET_PIN, env.adc[c].source != SRC_IDLE);
    env.port_vif.cb.ch_rst_n[c] <= 1'b0;
    env.clocks(10);
    env.port_vif.cb.ch_rst_n[c] <= 1'b1;
    env.wait_out_of_reset(c);
    env.apb.read(ch_addr(c, CH_EST_STATUS), value);
    if (value[0]) tb_error($sformatf("channel %0d: sweep still busy after a channel reset", c));
  endtask
endclass

// Tests of this file, asked for by name when the main list has none
function automatic bmj_tb_test create_cover_test(string name, bmj_tb_env env);
  bmj_tb_test_idle_reset idle_reset;
  case (name)
    "idle_reset": begin
      idle_reset = new(env);
      return idle_reset;
    end
    default: return null;
  endcase
endfunction
