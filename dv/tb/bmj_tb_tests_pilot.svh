// ============================================================================
// bmj_tb_tests_pilot.svh
// Pilot registers, events and resets under traffic
// ============================================================================

class bmj_tb_test_pilot_regs extends bmj_tb_test;
  localparam int SCAN_CHANNEL = 0;
  localparam int SCAN_WORDS = 600;

  int checks;

  function new(bmj_tb_env env);
    super.new(env);
  endfunction

  function void check(bit condition, string message);
    checks++;
    if (!condition) tb_error(message);
  endfunction

  task body();
    shadow_writes();
    status_at_reset();
    scan_and_reset();
  endtask

  // --------------------------------------------------------------------------
  // Shadows: the clamp of HALF_WINDOW, the stored SPACING, the sequences,
  // the radius and the ring select, each read back against the mirror
  // --------------------------------------------------------------------------
  task shadow_writes();
    bit [31:0] value;
    for (int c = 0; c < cfg.num_channels; c++) begin

      // Directed clamps: M = 7 at P = 16, then P = 64 alone lowers it to 1
      env.apb.write(ch_addr(c, CH_PILOT_CTRL), 32'h0000_7000);
      env.apb.read(ch_addr(c, CH_PILOT_CTRL), value);
      check(value[14:12] == 3'd7, $sformatf("HALF_WINDOW %0d at P = 16, written 7", value[14:12]));
      env.apb.write(ch_addr(c, CH_PILOT_CTRL), 32'h0000_0020, 4'h1);
      env.apb.read(ch_addr(c, CH_PILOT_CTRL), value);
      check(value[14:12] == 3'd1 && value[5:4] == 2'd2, $sformatf(
            "PILOT_CTRL 0x%08h after SPACING = 2 alone, HALF_WINDOW 1 expected", value));

      // A spacing code of 3 is stored as 2, with the clamp of P = 64
      env.apb.write(ch_addr(c, CH_PILOT_CTRL), 32'hFFFF_FFFF);
      env.apb.read(ch_addr(c, CH_PILOT_CTRL), value);
      check(value == 32'h000F_1721, $sformatf(
            "PILOT_CTRL 0x%08h after all ones, 0x000F1721 expected", value));

      // Random values and strobes, the mirror applies the same rules
      repeat (40) begin
        bit [7:0] offset;
        offset = CH_CFG_OFFSETS[rng.range(CH_CFG_PILOT_FIRST, $size(CH_CFG_OFFSETS)-1)];
        if (rng.chance(0.3)) offset = CH_PILOT_CTRL;
        if (rng.chance(0.1)) offset = CH_FOE_CTRL;
        env.apb.write(ch_addr(c, offset), 32'(rng.next()), 4'(rng.range(0, 15)));
        env.apb.read(ch_addr(c, offset), value);
      end

      // Back to the reset values, pilot mode off
      env.apb.write(ch_addr(c, CH_PILOT_CTRL), PILOT_CTRL_RESET);
      env.apb.write(ch_addr(c, CH_CMA_RADIUS), CMA_RADIUS_RESET);
      env.apb.write(ch_addr(c, CH_FOE_CTRL), ch_reset_value(CH_FOE_CTRL, cfg.fft_points));
      for (int r = 0; r < 4; r++) begin
        env.apb.write(ch_addr(c, CH_PILOT_SEQ_OFFSETS[r]), PILOT_SEQ_X_RESET[r]);
        env.apb.write(ch_addr(c, CH_PILOT_SEQ_OFFSETS[4+r]), PILOT_SEQ_Y_RESET[r]);
      end
    end

    // The second interrupt pair holds events 0 to 2 of each channel
    env.apb.write(REG_IRQ2_ENABLE, 32'hFFFF_FFFF);
    env.apb.read(REG_IRQ2_ENABLE, value);
    env.apb.write(REG_IRQ2_ENABLE, 32'h0);
  endtask

  // --------------------------------------------------------------------------
  // Pilot mode never committed: status, counters and events read zero under
  // traffic, and the read-only registers refuse writes
  // --------------------------------------------------------------------------
  task status_at_reset();
    bit [31:0] value;
    traffic(0.1, 90);
    env.clocks(cfg.latency + 20);
    for (int c = 0; c < cfg.num_channels; c++) begin
      command(c, CMD_COMMIT);
      command(c, CMD_SNAPSHOT);
      env.apb.read(ch_addr(c, CH_PILOT_STATUS), value);
      env.apb.read(ch_addr(c, CH_PILOT_ERRORS), value);
      env.apb.read(ch_addr(c, CH_LOCK_LOSSES), value);
      env.apb.expect_error(1, ch_addr(c, CH_PILOT_STATUS), 32'(rng.next()));
      env.apb.expect_error(1, ch_addr(c, CH_PILOT_ERRORS), 32'(rng.next()));
      env.apb.expect_error(1, ch_addr(c, CH_LOCK_LOSSES), 32'(rng.next()));
    end
    env.apb.read(REG_IRQ2_STATUS, value);
  endtask

  // --------------------------------------------------------------------------
  // Pilot mode on random data: SEARCH from the first word of the new set at
  // the ports, never a lock, then a channel reset with a read of
  // PILOT_STATUS in the first clock after it and SEARCH again L clocks later
  // --------------------------------------------------------------------------
  task scan_and_reset();
    bit     [31:0] value;
    bit     [31:0] rdata;
    bit            error;
    longint        release_edge;
    int            c;
    c = SCAN_CHANNEL;
    env.scoreboard[c].pilot_quiet.delete();
    begin
      longint whole[2];
      whole[0] = 0;
      whole[1] = longint'(1) << 60;
      env.scoreboard[c].pilot_quiet.push_back(whole);
    end

    // P = 16 with the reset DWELL (D = 2), so a scan takes 512 words
    env.apb.write(ch_addr(c, CH_PILOT_CTRL), PILOT_CTRL_RESET & ~32'h30 | 32'h1);
    env.apb.write(ch_addr(c, CH_CMD), CMD_COMMIT);
    env.apb.read(ch_addr(c, CH_PILOT_STATUS), value);
    check(value == 0, $sformatf("PILOT_STATUS 0x%08h straight after the COMMIT", value));
    env.clocks(cfg.latency + 2 * cfg.block_clocks + 8);
    repeat (SCAN_WORDS / 8) begin
      env.apb.read(ch_addr(c, CH_PILOT_STATUS), value);
      check(value == 32'h0001_0001, $sformatf(
            "PILOT_STATUS 0x%08h on random data with pilot mode on, SEARCH expected", value));
      env.clocks(4);
    end

    // Channel reset in mid-scan, the read completing in the first clock after it
    env.port_vif.cb.ch_rst_n[c] <= 1'b0;
    env.clocks(rng.range(6, 30));
    env.port_vif.cb.ch_rst_n[c] <= 1'b1;
    release_edge = edge_now();
    env.apb.access_at(release_edge + 4, 0, ch_addr(c, CH_PILOT_STATUS), 0, EXP_OK, rdata, error);
    check(!error && rdata == 0, $sformatf(
          "PILOT_STATUS 0x%08h (error %0d) in the first clock after the channel reset", rdata, error
          ));

    // The reset model takes the release at the edge that completes the read
    env.clocks(1);
    check(env.resets.release_sample[c] == release_edge + 4, $sformatf(
          "channel released at %0d, the read completed at %0d",
          env.resets.release_sample[c],
          release_edge + 4
          ));
    release_edge = env.resets.release_sample[c];
    env.apb.access_at(release_edge + cfg.latency - 4, 0, ch_addr(c, CH_PILOT_STATUS), 0, EXP_OK,
                      rdata, error);
    check(rdata == 0, $sformatf("PILOT_STATUS 0x%08h before block 0 reached the ports", rdata));
    env.apb.access_at(release_edge + cfg.latency + 8, 0, ch_addr(c, CH_PILOT_STATUS), 0, EXP_OK,
                      rdata, error);
    check(rdata == 32'h0001_0001, $sformatf(
          "PILOT_STATUS 0x%08h after block 0 reached the ports with EN kept, SEARCH expected", rdata
          ));
    env.clocks(SCAN_WORDS);

    // Off again, and no lock, loss or pilot error was flagged
    env.apb.write(ch_addr(c, CH_PILOT_CTRL), PILOT_CTRL_RESET);
    command(c, CMD_COMMIT);
    env.clocks(cfg.latency + 2 * cfg.block_clocks + 8);
    env.apb.read(ch_addr(c, CH_PILOT_STATUS), value);
    check(value == 0, $sformatf("PILOT_STATUS 0x%08h with pilot mode off again", value));
    command(c, CMD_SNAPSHOT);
    env.apb.read(ch_addr(c, CH_PILOT_ERRORS), value);
    check(value == 0, $sformatf("PILOT_ERRORS %0d on random data", value));
    env.apb.read(ch_addr(c, CH_LOCK_LOSSES), value);
    check(value == 0, $sformatf("LOCK_LOSSES %0d on random data", value));
    env.apb.read(REG_IRQ2_STATUS, value);
    check(value[8*c+1+:2] == 0, $sformatf(
          "IRQ2_STATUS 0x%08h flags a pilot event on random data", value));
  endtask

  task finish();
    tb_info($sformatf(
            "pilot register test: %0d checks, %0d PILOT_STATUS reads",
            checks,
            env.regs.pilot_status_reads
            ));
    measure_latency();
  endtask
endclass

// ============================================================================
// Channel reset under a lock
// ============================================================================

// Channel 1 runs the scenario to word CUT_WORD, locked, and is reset there
// under traffic. Its scenario then runs again from word 0 and is scored
// against the model like channel 0, so the new lock, the phase, the masks
// and the events come from the model as for a first run.
class bmj_tb_test_pilot_reset extends bmj_tb_test_scenario;
  localparam int RESET_CHANNEL = 1;
  localparam int CUT_WORD = 2700;
  localparam int REPLAY_CLOCKS = 1500;
  localparam int EVENT_RESET = 6;

  longint first_start;
  int     checks;

  function new(bmj_tb_env env);
    super.new(env);
  endfunction

  function void check(bit condition, string message);
    checks++;
    if (!condition) tb_error(message);
  endfunction

  virtual function longint replay_delay(int c);
    return c == RESET_CHANNEL ? longint'(CUT_WORD + REPLAY_CLOCKS) : 0;
  endfunction

  // Pilot changes of the first run, its quiet masks, and the reset
  virtual function void add_test_events();
    int        c;
    bit [31:0] ctrl;
    c = RESET_CHANNEL;
    if (cfg.num_channels <= c || cfg.block_clocks != 1) begin
      tb_error("pilot_reset needs the small build");
      return;
    end
    for (int p = 0; p < 2; p++) begin
      int lock_word;
      lock_word = scenario.get_model($sformatf("pilot_lock_word_%0d", p));
      if (lock_word < 0 || lock_word + 64 > CUT_WORD || scenario.get_model(
              $sformatf("pilot_losses_%0d", p)
          ) != 0)
        tb_error($sformatf("the model's output %0d is not locked by word %0d", p, CUT_WORD - 64));
    end
    first_start = stream_start[c] - replay_delay(c);
    ctrl        = scenario.pilot_ctrl(-1);
    add_first_quiet(0, pilot_quiet_words(ctrl));
    for (int i = 0; i < scenario.pilot_changes(); i++) begin
      int m;
      m = scenario.get($sformatf("pilot_change_%0d_clock", i));
      if (m >= CUT_WORD) break;
      add_event(first_start + m - 48, c, EVENT_PILOT, i);
      add_event(first_start + m - 2, c, EVENT_COMMIT);
      if (scenario.pilot_ctrl(i) != ctrl)
        add_first_quiet(m, pilot_quiet_words(scenario.pilot_ctrl(i)));
      ctrl = scenario.pilot_ctrl(i);
    end
    add_event(first_start + CUT_WORD, c, EVENT_RESET);
  endfunction

  // Quiet masks of the first run, which end before the reset
  function void add_first_quiet(int first, int words);
    longint from;
    longint cut;
    longint interval[2];
    from = first_start + first + cfg.latency;
    cut  = first_start + CUT_WORD;
    foreach (env.scoreboard[RESET_CHANNEL].pilot_quiet[i]) begin
      if (env.scoreboard[RESET_CHANNEL].pilot_quiet[i][0] < cut &&
          env.scoreboard[RESET_CHANNEL].pilot_quiet[i][1] > from)
        env.scoreboard[RESET_CHANNEL].pilot_quiet[i][1] = from;
    end
    interval[0] = from;
    interval[1] = words < 0 || from + longint'(words) > cut ? cut : from + longint'(words);
    env.scoreboard[RESET_CHANNEL].pilot_quiet.push_back(interval);
  endfunction

  virtual task run_test_event(timed_event_t item);
    if (item.kind != EVENT_RESET) begin
      tb_error($sformatf("timed command of unknown kind %0d", item.kind));
      return;
    end
    reset_under_lock(item.channel, item.at);
  endtask

  task reset_under_lock(int c, longint at);
    bit     [31:0] value;
    bit     [31:0] rdata;
    bit            error;
    longint        release_edge;

    // Locked on both outputs, events and counters of the first run
    command(c, CMD_SNAPSHOT);
    env.apb.read(ch_addr(c, CH_PILOT_STATUS), value);
    check(value[1:0] == 2'(PILOT_STATE_LOCKED) && value[17:16] == 2'(PILOT_STATE_LOCKED), $sformatf(
          "channel %0d: PILOT_STATUS 0x%08h before the reset, both LOCKED expected", c, value));
    env.apb.read(ch_addr(c, CH_LOCK_LOSSES), value);
    check(value == 0, $sformatf("channel %0d: LOCK_LOSSES %0d before the reset", c, value));
    env.apb.read(REG_IRQ2_STATUS, value);
    check(value[8*c+PILOT_EVENT_LOCK] && !value[8*c+PILOT_EVENT_LOSS], $sformatf(
          "channel %0d: IRQ2_STATUS 0x%08h before the reset, lock event alone expected", c, value));
    while (edge_now() < at) env.clocks(1);

    // Reset under traffic. The ADC model waits for the replay from the
    // channel's scored stream start on.
    env.port_vif.cb.ch_rst_n[c] <= 1'b0;
    env.clocks(8);
    env.adc[c].start_sample = stream_start[c];
    env.adc[c].start_scenario(scenario);
    env.clocks(rng.range(4, 20));
    env.port_vif.cb.ch_rst_n[c] <= 1'b1;
    release_edge = edge_now();
    env.apb.access_at(release_edge + 4, 0, ch_addr(c, CH_PILOT_STATUS), 0, EXP_OK, rdata, error);
    check(!error && rdata == 0, $sformatf(
          "channel %0d: PILOT_STATUS 0x%08h (error %0d) in the first clock after the reset",
          c,
          rdata,
          error
          ));
    env.clocks(1);
    check(env.resets.release_sample[c] == release_edge + 4, $sformatf(
          "channel %0d: released at %0d, the read completed at %0d",
          c,
          env.resets.release_sample[c],
          release_edge + 4
          ));

    // The reset clears the counters and their snapshot, keeps the events
    // and flags none of its own
    env.apb.read(ch_addr(c, CH_PILOT_ERRORS), value);
    check(value == 0, $sformatf("channel %0d: PILOT_ERRORS %0d after the reset", c, value));
    env.apb.read(ch_addr(c, CH_LOCK_LOSSES), value);
    check(value == 0, $sformatf("channel %0d: LOCK_LOSSES %0d after the reset", c, value));
    env.apb.read(REG_IRQ2_STATUS, value);
    check(value[8*c+PILOT_EVENT_LOCK] && !value[8*c+PILOT_EVENT_LOSS], $sformatf(
          "channel %0d: IRQ2_STATUS 0x%08h after the reset, the lock event kept alone expected",
          c,
          value
          ));

    // Lock event cleared, so that the replay must flag its own lock
    env.apb.write(REG_IRQ2_STATUS, 32'h1 << (8 * c + PILOT_EVENT_LOCK));
    env.apb.read(REG_IRQ2_STATUS, value);
    check(value[8*c+:3] == 0, $sformatf(
          "channel %0d: IRQ2_STATUS 0x%08h after clearing the lock event", c, value));

    // Pilot mode off until the conditions of use hold again, the settings
    // of word 0, and a new coefficient bank
    env.apb.write(ch_addr(c, CH_PILOT_CTRL), scenario.pilot_ctrl(-1));
    command(c, CMD_COMMIT | CMD_APPLY);
    wait_bank(c, clamp_disp(int'($signed(18'(scenario.get("reg_DISP"))))));

    // The dumps that score.py reads hold the replay alone
    env.scoreboard[c].close_dump();
    env.scoreboard[c].open_dump(dump_paths[c]);
    env.scoreboard[c].dump_lines = 0;
    env.scoreboard[c].close_pilot_dump();
    env.scoreboard[c].open_pilot_dump(pilot_dump_paths[c]);
    check(edge_now() + 48 < stream_start[c], $sformatf(
          "channel %0d: ready at edge %0d, the replay starts at %0d", c, edge_now(), stream_start[c]
          ));
    tb_info($sformatf(
            "channel %0d: reset at word %0d of the first run, released at edge %0d, replay from edge %0d",
            c,
            CUT_WORD,
            release_edge + 4,
            stream_start[c]
            ));
  endtask

  virtual task finish();
    super.finish();
    tb_info($sformatf("pilot reset test: %0d checks", checks));
  endtask
endclass

function automatic bmj_tb_test create_pilot_test(string name, bmj_tb_env env);
  bmj_tb_test_pilot_regs  pilot_regs;
  bmj_tb_test_pilot_reset pilot_reset;
  case (name)
    "pilot_regs": begin
      pilot_regs = new(env);
      return pilot_regs;
    end
    "pilot_reset": begin
      pilot_reset = new(env);
      return pilot_reset;
    end
    default: return null;
  endcase
endfunction
