// ============================================================================
// bmj_tb_tests.svh
// Top-level tests, chosen by +TEST
// ============================================================================

virtual class bmj_tb_test;
  bmj_tb_env env;
  bmj_tb_cfg cfg;
  bmj_tb_rng rng;

  function new(bmj_tb_env env);
    this.env = env;
    this.cfg = env.cfg;
    rng      = new(64'(cfg.seed) * 64'd6364136223846793005 + 64'd1442695040888963407);
  endfunction

  pure virtual task body();

  task run();
    fork
      env.run();
    join_none
    env.startup();
    body();
    for (int c = 0; c < NUM_CHANNELS_MAX; c++) env.adc[c].source = SRC_IDLE;
    env.clocks(cfg.latency + 8);
    finish();
  endtask

  virtual task finish();
  endtask

  // --------------------------------------------------------------------------
  // Shared steps
  // --------------------------------------------------------------------------
  function void traffic(real gap_probability, int amplitude);
    for (int c = 0; c < cfg.num_channels; c++) env.adc[c].start_random(gap_probability, amplitude);
  endfunction

  function int clamp_disp(int value);
    if (value > cfg.disp_max) return cfg.disp_max;
    if (value < -cfg.disp_max) return -cfg.disp_max;
    return value;
  endfunction

  // Waits until the bank holds value, the generator is idle and no commit is pending
  task wait_bank(int c, int value, int limit_clocks = 20000);
    bit [31:0] status;
    bit [31:0] active;
    int        waited;
    waited = 0;
    forever begin
      env.apb.read(ch_addr(c, CH_STATUS), status);
      env.apb.read(ch_addr(c, CH_DISP_ACTIVE), active);
      if (status[0] && !status[1] && !status[2] && int'($signed(active)) == value) break;
      env.clocks(8);
      waited += 12;
      if (waited > limit_clocks) begin
        tb_error($sformatf(
                 "channel %0d: bank not valid with %0d after %0d clocks (STATUS 0x%0h, DISP_ACTIVE %0d)",
                 c,
                 value,
                 waited,
                 status,
                 int'($signed(
                     active
                 ))
                 ));
        break;
      end
    end
  endtask

  task check_latency_register();
    bit [31:0] latency;
    env.apb.read(REG_LATENCY, latency);
    if (latency != 32'(cfg.latency))
      tb_error($sformatf("LATENCY register %0d, build function %0d", latency, cfg.latency));
  endtask

  // Independent latency from the lane-valid tags on every channel
  function void measure_latency();
    for (int c = 0; c < cfg.num_channels; c++) begin
      int measured;
      int candidates;
      int words;
      measured = env.scoreboard[c].measure_latency(2 * cfg.latency_target, candidates, words);
      tb_info($sformatf(
              "channel %0d: measured latency %0d clocks over %0d tagged words (%0d lags fit), build %0d, target %0d or fewer",
              c,
              measured,
              words,
              candidates,
              cfg.latency,
              cfg.latency_target
              ));
      if (measured < 0) tb_error($sformatf("channel %0d: no lag fits the tagged words", c));
      else begin
        if (candidates != 1)
          tb_error($sformatf("channel %0d: %0d lags fit, tags too weak", c, candidates));
        if (measured != cfg.latency)
          tb_error($sformatf(
                   "channel %0d: measured latency %0d, build says %0d", c, measured, cfg.latency));
        if (measured != cfg.latency_stated)
          tb_error($sformatf(
                   "channel %0d: measured latency %0d, the interface specification states %0d",
                   c,
                   measured,
                   cfg.latency_stated
                   ));
        if (measured > cfg.latency_target)
          tb_error($sformatf(
                   "channel %0d: latency %0d above the target %0d", c, measured, cfg.latency_target
                   ));
      end
    end
  endfunction

  // Random shadow value for one configuration register
  function bit [31:0] random_config(bit [7:0] offset);
    bit [31:0] value;
    value = 32'(rng.next());
    if (offset == CH_DISP) value = 32'(rng.range(-cfg.disp_max - 3000, cfg.disp_max + 3000));
    return value;
  endfunction

  // Backpropagation settings with every tap and XI often at a limit
  function int random_limit(int least, int most, int spread);
    case (rng.range(
        0, 5
    ))
      0: return most;
      1: return least;
      2: return 0;
      3: return rng.range(least, most);
      default: return rng.range(-spread, spread);
    endcase
  endfunction

  task program_dbp(int c, bit en, int xi, int taps[DBP_TAPS], bit commit = 1);
    env.apb.write(ch_addr(c, CH_DBP_XI), 32'(xi));
    env.apb.write(ch_addr(c, CH_DBP_TAP01), {16'(taps[1]), 16'(taps[0])});
    env.apb.write(ch_addr(c, CH_DBP_TAP23), {16'(taps[3]), 16'(taps[2])});
    env.apb.write(ch_addr(c, CH_DBP_TAP45), {16'(taps[5]), 16'(taps[4])});
    env.apb.write(ch_addr(c, CH_DBP_TAP67), {16'(taps[7]), 16'(taps[6])});
    env.apb.write(ch_addr(c, CH_DBP_TAP8), 32'(taps[8]));
    env.apb.write(ch_addr(c, CH_DBP_CTRL), 32'(en));
    if (commit) command(c, CMD_COMMIT);
  endtask

  task random_dbp(int c, bit en);
    int xi;
    int taps[DBP_TAPS];
    xi = random_limit(DBP_XI_LEAST, DBP_XI_MOST, 8192);
    if (en && xi == 0) xi = rng.range(1, 4096);
    foreach (taps[k]) taps[k] = random_limit(DBP_TAP_LEAST, DBP_TAP_MOST, 4096);
    program_dbp(c, en, xi, taps);
  endtask

  task command(int c, bit [31:0] bits, expect_e expectation = EXP_OK);
    env.apb.write(ch_addr(c, CH_CMD), bits, 4'hF, expectation);
  endtask
endclass

// ----------------------------------------------------------------------------
// Latency and conservation with tagged gaps
// ----------------------------------------------------------------------------
class bmj_tb_test_latency extends bmj_tb_test;
  function new(bmj_tb_env env);
    super.new(env);
  endfunction

  task body();
    int length;
    length = cfg.clocks > 0 ? cfg.clocks : 3 * cfg.latency_target;
    check_latency_register();
    traffic(0.3, 100);
    env.clocks(length);
  endtask

  task finish();
    measure_latency();
  endtask
endclass

// ----------------------------------------------------------------------------
// Register map: reset values, masks, strobes, errors
// ----------------------------------------------------------------------------
class bmj_tb_test_apb_regs extends bmj_tb_test;
  function new(bmj_tb_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] value;
    traffic(0.1, 60);

    // Global page, then every channel page at reset
    for (int offset = 0; offset <= 'h24; offset += 4) env.apb.read(12'(offset), value);
    for (int c = 0; c < cfg.num_channels; c++) begin
      env.apb.read(ch_addr(c, CH_CTRL), value);
      env.apb.read(ch_addr(c, CH_CMD), value);
      foreach (CH_CFG_OFFSETS[i]) env.apb.read(ch_addr(c, CH_CFG_OFFSETS[i]), value);
      foreach (CH_STATUS_OFFSETS[i]) env.apb.read(ch_addr(c, CH_STATUS_OFFSETS[i]), value);
      env.apb.read(ch_addr(c, CH_EST_STATUS), value);
      env.apb.write(ch_addr(c, CH_EST_STATUS), 32'h2);
      env.apb.read(ch_addr(c, CH_SYNTH), value);
      if (value[31:16] != 0) tb_error("SYNTH upper half set");
    end

    // Read-write registers with random data and strobes
    repeat (200) begin
      int       c;
      bit [7:0] offset;
      bit [3:0] strobe;
      c = rng.range(0, cfg.num_channels - 1);
      offset = rng.chance(0.3) ? CH_DBP_OFFSETS[rng.range(0, $size(CH_DBP_OFFSETS)-1)] :
          CH_CFG_OFFSETS[rng.range(0, 12)];
      strobe = 4'(rng.range(0, 15));
      env.apb.write(ch_addr(c, offset), 32'(rng.next()), strobe);
      env.apb.read(ch_addr(c, offset), value);
      if (rng.chance(0.2)) begin
        env.apb.write(REG_SCRATCH, 32'(rng.next()), 4'(rng.range(0, 15)));
        env.apb.read(REG_SCRATCH, value);
        env.apb.write(REG_IRQ_ENABLE, 32'(rng.next()), 4'(rng.range(0, 15)));
        env.apb.read(REG_IRQ_ENABLE, value);
        env.apb.write(REG_IRQ2_ENABLE, 32'(rng.next()), 4'(rng.range(0, 15)));
        env.apb.read(REG_IRQ2_ENABLE, value);
      end
    end

    // Read-only registers refuse writes and keep their value
    foreach (CH_STATUS_OFFSETS[i])
      env.apb.expect_error(1, ch_addr(rng.range(0, cfg.num_channels - 1), CH_STATUS_OFFSETS[i]),
                           32'(rng.next()));
    for (int offset = 0; offset <= 16; offset += 4) begin
      env.apb.expect_error(1, 12'(offset), 32'(rng.next()));
      env.apb.read(12'(offset), value);
    end

    // Addresses off the word grid
    for (int offset = 1; offset < 4; offset++) begin
      env.apb.expect_error(0, 12'(offset));
      env.apb.expect_error(1, ch_addr(0, 8'(CH_MODE + offset)), 32'(rng.next()));
    end

    // Unmapped addresses and pages of absent channels
    for (int offset = 'h28; offset < 'h100; offset += 4) begin
      if (rng.chance(0.3)) env.apb.expect_error(rng.chance(0.5), 12'(offset), 32'(rng.next()));
    end
    for (int c = 0; c < cfg.num_channels; c++) begin
      bit [7:0] holes[6];
      holes = '{8'h58, 8'h5C, 8'hE8, 8'hEC, 8'hF4, 8'hFC};
      foreach (holes[i]) begin
        env.apb.expect_error(0, ch_addr(c, holes[i]));
        env.apb.expect_error(1, ch_addr(c, holes[i]), 32'(rng.next()));
      end
    end
    for (int page = cfg.num_channels + 1; page < 16; page++) begin
      env.apb.expect_error(0, 12'(256 * page));
      env.apb.expect_error(1, 12'(256 * page + 4 * rng.range(0, 15)), 32'(rng.next()));
    end

    // Soft reset bit reads back and releases the channel again
    env.apb.write(ch_addr(0, CH_CTRL), 32'h1);
    env.apb.read(ch_addr(0, CH_CTRL), value);
    env.apb.read(ch_addr(0, CH_STATUS), value, EXP_ERR);
    env.apb.write(ch_addr(0, CH_CTRL), 32'h0);
    env.apb.read(ch_addr(0, CH_STATUS), value, EXP_OK);

    // Interrupt status clears by writing ones
    env.apb.read(REG_IRQ_STATUS, value);
    env.apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    env.apb.read(REG_IRQ2_STATUS, value);
    env.apb.write(REG_IRQ2_STATUS, 32'hFFFF_FFFF);
    env.apb.read(REG_IRQ2_STATUS, value);
    env.clocks(4);
  endtask
endclass

// ----------------------------------------------------------------------------
// Random reprogramming, APPLY and COMMIT storms under traffic
// ----------------------------------------------------------------------------
class bmj_tb_test_random extends bmj_tb_test;
  function new(bmj_tb_env env);
    super.new(env);
  endfunction

  task body();
    int operations;
    int last_disp  [NUM_CHANNELS_MAX];
    operations = cfg.clocks > 0 ? cfg.clocks / 8 : 120;
    env.commit_check_on = 1;
    traffic(0.2, 90);
    for (int c = 0; c < NUM_CHANNELS_MAX; c++) last_disp[c] = 0;

    // Backpropagation on with a nonzero XI on one channel in every run
    random_dbp(int'(cfg.seed % cfg.num_channels), 1);
    for (int c = 0; c < cfg.num_channels; c++)
      if (c != int'(cfg.seed % cfg.num_channels) && rng.chance(0.5)) random_dbp(c, rng.chance(0.5));
    repeat (operations) begin
      int        c;
      int        choice;
      bit [ 7:0] offset;
      bit [31:0] value;
      c      = rng.range(0, cfg.num_channels - 1);
      choice = rng.range(0, 10);
      case (choice)
        0, 1: begin
          offset = CH_CFG_OFFSETS[rng.range(1, 12)];
          env.apb.write(ch_addr(c, offset), random_config(offset), 4'(rng.range(0, 15)));
        end
        2: begin
          // Shadow write, COMMIT, shadow write, COMMIT back to back
          env.apb.write(ch_addr(c, CH_FFT_SCALE), 32'(rng.next()));
          command(c, CMD_COMMIT);
          env.apb.write(ch_addr(c, CH_FFT_SCALE), 32'(rng.next()));
          env.apb.write(ch_addr(c, CH_MODE), 32'(rng.range(0, 1)));
          command(c, CMD_COMMIT);
          command(c, CMD_COMMIT);
        end
        3: begin
          env.apb.write(ch_addr(c, CH_MODE), 32'(rng.range(0, 1)));
          command(c, CMD_COMMIT);
        end
        4, 5: begin
          // APPLY storms: consecutive transfers, the closest the bus allows
          int count;
          count = rng.range(1, 4);
          repeat (count) begin
            last_disp[c] = rng.range(-cfg.disp_max - 3000, cfg.disp_max + 3000);
            env.apb.write(ch_addr(c, CH_DISP), 32'(last_disp[c]));
            command(c, CMD_APPLY);
            if (rng.chance(0.5)) command(c, CMD_APPLY);
          end
        end
        6: command(c, rng.chance(0.5) ? CMD_SNAPSHOT : (CMD_SNAPSHOT | CMD_CLEAR));
        7: begin
          offset = CH_STATUS_OFFSETS[rng.range(0, $size(CH_STATUS_OFFSETS)-1)];
          env.apb.read(ch_addr(c, offset), value);
        end
        8: command(c, CMD_APPLY | CMD_COMMIT);
        9: random_dbp(c, rng.chance(0.6));
        default: env.apb.write(ch_addr(c, CH_CMD), 32'(rng.range(0, 31)), 4'h0);
      endcase
      env.clocks(rng.range(0, 2 * cfg.block_clocks + 1));
    end

    // The last value applied ends up active
    for (int c = 0; c < cfg.num_channels; c++) begin
      env.apb.write(ch_addr(c, CH_DISP), 32'(last_disp[c]));
      command(c, CMD_APPLY);
    end
    for (int c = 0; c < cfg.num_channels; c++) wait_bank(c, clamp_disp(last_disp[c]));
  endtask

  task finish();
    measure_latency();
  endtask
endclass

// ----------------------------------------------------------------------------
// Channel resets under traffic, commands around them
// ----------------------------------------------------------------------------
class bmj_tb_test_channel_reset extends bmj_tb_test;
  int applied[NUM_CHANNELS_MAX];

  function new(bmj_tb_env env);
    super.new(env);
  endfunction

  // Command with a visible effect: APPLY of a new value or COMMIT of a new mode
  function bit [31:0] pick_command(int c);
    case (rng.range(
        0, 2
    ))
      0: return CMD_APPLY;
      1: return CMD_COMMIT;
      default: return CMD_SNAPSHOT;
    endcase
  endfunction

  task body();
    int rounds;
    rounds = cfg.clocks > 0 ? cfg.clocks / 100 : 8;
    env.commit_check_on = 1;
    traffic(0.2, 90);
    for (int c = 0; c < NUM_CHANNELS_MAX; c++) applied[c] = 0;
    env.clocks(20);
    repeat (rounds) begin
      int                 c;
      reset_kind_e        kind;
      longint             start;
      bit          [31:0] rdata;
      bit                 error;
      bit          [31:0] cmd;
      int                 hold;
      c    = rng.range(0, cfg.num_channels - 1);
      kind = reset_kind_e'(rng.range(0, 2));
      hold = rng.range(6, 40);
      env.coverage.reset_cg.sample(kind, 1);

      // A new mode and dispersion wait in the shadows for the commands
      env.apb.write(ch_addr(c, CH_MODE), 32'(rng.range(0, 1)));
      env.apb.write(ch_addr(c, CH_DISP), 32'(rng.range(-cfg.disp_max, cfg.disp_max)));

      // Entry: the last edge before reset accepts, the first refuses
      if (kind == RESET_SOFT) begin
        env.apb.write(ch_addr(c, CH_CTRL), 32'h1);
        start = edge_now();
        env.apb.access_at(start + 2, 1, ch_addr(c, CH_CMD), pick_command(c), EXP_ERR, rdata, error);
      end else begin
        env.port_vif.cb.ch_rst_n[c] <= 1'b0;
        start = edge_now();
        if (rng.chance(0.5)) begin
          env.apb.access_at(start + 3, 1, ch_addr(c, CH_CMD), CMD_SNAPSHOT, EXP_OK, rdata, error);
        end else begin
          env.apb.access_at(start + 4, 1, ch_addr(c, CH_CMD), pick_command(c), EXP_ERR, rdata,
                            error);
        end
        if (kind == RESET_BOTH) env.apb.write(ch_addr(c, CH_CTRL), 32'h1);
      end

      // In reset: commands and status refused, configuration writable
      env.apb.write(ch_addr(c, CH_CMD), CMD_APPLY | CMD_COMMIT, 4'hF, EXP_ERR);
      env.apb.read(ch_addr(c, CH_STATUS_OFFSETS[rng.range(0, $size(CH_STATUS_OFFSETS)-1)]), rdata,
                   EXP_ERR);
      env.apb.write(ch_addr(c, CH_FEC_SCALE), 32'(rng.range(64, 128)));
      env.apb.read(ch_addr(c, CH_FEC_SCALE), rdata, EXP_OK);
      env.apb.read(ch_addr(c, CH_CTRL), rdata, EXP_OK);
      env.clocks(hold);

      // Release: the last edge in reset refuses, the first after accepts
      if (kind == RESET_BOTH) begin
        env.port_vif.cb.ch_rst_n[c] <= 1'b1;
        env.clocks(6);
      end
      cmd = pick_command(c);
      if (kind == RESET_PIN) begin
        env.port_vif.cb.ch_rst_n[c] <= 1'b1;
        start = edge_now();
        if (rng.chance(0.5)) begin
          env.apb.access_at(start + 3, 1, ch_addr(c, CH_CMD), cmd, EXP_ERR, rdata, error);
          env.apb.access_at(start + 5, 1, ch_addr(c, CH_CMD), cmd, EXP_OK, rdata, error);
        end else begin
          env.apb.access_at(start + 4, 1, ch_addr(c, CH_CMD), cmd, EXP_OK, rdata, error);
        end
      end else begin
        env.apb.write(ch_addr(c, CH_CTRL), 32'h0);
        start = edge_now();
        env.apb.access_at(start + 2, 1, ch_addr(c, CH_CMD), cmd, EXP_OK, rdata, error);
      end

      // Acted on: an APPLY lands in the bank
      if (cmd == CMD_APPLY) begin
        bit [31:0] disp;
        env.apb.read(ch_addr(c, CH_DISP), disp);
        wait_bank(c, clamp_disp(int'($signed(disp))));
      end
      env.clocks(rng.range(2, 30));
    end
  endtask

  task finish();
    for (int c = 0; c < cfg.num_channels; c++) begin
      if (env.resets.resets_seen[c] < 1 && cfg.num_channels == 1)
        tb_error("no channel reset happened");
    end
  endtask
endclass

// ----------------------------------------------------------------------------
// Global reset in mid-traffic
// ----------------------------------------------------------------------------
class bmj_tb_test_global_reset extends bmj_tb_test;
  function new(bmj_tb_env env);
    super.new(env);
  endfunction

  task body();
    bit     [31:0] value;
    bit            error;
    longint        release_edge;
    traffic(0.2, 90);
    repeat (2) begin
      // Configuration that the reset must clear
      for (int c = 0; c < cfg.num_channels; c++) begin
        env.apb.write(ch_addr(c, CH_FEC_SCALE), 32'(rng.range(1, 255)));
        env.apb.write(ch_addr(c, CH_MODE), 32'h1);
        env.apb.write(ch_addr(c, CH_DBP_CTRL), 32'h1);
        env.apb.write(ch_addr(c, CH_DBP_XI), 32'(rng.next()));
        env.apb.write(ch_addr(c, CH_DBP_TAP45), 32'(rng.next()));
        command(c, CMD_COMMIT);
      end
      env.apb.write(REG_SCRATCH, 32'(rng.next()));
      env.apb.write(REG_IRQ2_ENABLE, 32'(rng.next()));
      env.clocks(rng.range(cfg.latency / 2, cfg.latency + 20));

      // Asynchronous assertion inside a clock, synchronous release
      env.apb.bus.get(1);
      #(rng.range(100, CLK_PERIOD_PS - 100));
      env.port_vif.rst_n = 1'b0;
      env.coverage.reset_cg.sample(RESET_GLOBAL, 1);
      env.clocks(rng.range(2, 10));
      release_edge = edge_now();
      #(CLK_PERIOD_PS / 2);
      env.port_vif.rst_n = 1'b1;
      @(env.port_vif.cb);
      env.apb.bus.put(1);
      env.apb.access_at(release_edge + 3, 0, REG_SCRATCH, 0, EXP_OK, value, error);

      // Every register is back at its reset value
      for (int offset = 0; offset <= 'h24; offset += 4) env.apb.read(12'(offset), value);
      for (int c = 0; c < cfg.num_channels; c++) begin
        foreach (CH_CFG_OFFSETS[i]) env.apb.read(ch_addr(c, CH_CFG_OFFSETS[i]), value);
        env.apb.read(ch_addr(c, CH_CTRL), value);
      end
      env.clocks(cfg.latency + 20);
    end
  endtask

  task finish();
    measure_latency();
  endtask
endclass

// ----------------------------------------------------------------------------
// Unity filter: FFT and IFFT at the probes, round trip
// ----------------------------------------------------------------------------
class bmj_tb_test_unity extends bmj_tb_test;
  string dump_path;

  function new(bmj_tb_env env);
    super.new(env);
  endfunction

  task body();
    int blocks;
    blocks    = cfg.clocks > 0 ? cfg.clocks : 48 * cfg.block_clocks + cfg.latency;
    dump_path = {cfg.out_dir, "/probe_dump.txt"};
    for (int c = 0; c < cfg.num_channels; c++) begin
      env.apb.write(ch_addr(c, CH_DISP), 32'h0);
      command(c, CMD_APPLY);
    end
    for (int c = 0; c < cfg.num_channels; c++) wait_bank(c, 0);
    bmj_tb_probe_hub::dump_fd = $fopen(dump_path, "w");
    if (bmj_tb_probe_hub::dump_fd == 0) tb_error($sformatf("cannot open %s", dump_path));
    bmj_tb_probe_hub::dump_on      = 1;
    bmj_tb_probe_hub::roundtrip_on = 1;
    traffic(0.0, 100);
    env.clocks(blocks);
  endtask

  task finish();
    int    status;
    string command_line;
    $fclose(bmj_tb_probe_hub::dump_fd);
    for (int c = 0; c < cfg.num_channels; c++) begin
      real sqnr;
      real p_sqnr;
      sqnr =
          bmj_tb_probe_hub::db(bmj_tb_probe_hub::signal_power[c], bmj_tb_probe_hub::error_power[c]);
      p_sqnr = bmj_tb_probe_hub::db(bmj_tb_probe_hub::p_signal[c], bmj_tb_probe_hub::p_error[c]);
      tb_info($sformatf(
              "channel %0d: unity round trip over %0d blocks, SQNR %0.1f dB, |x|^2+|y|^2 %0.1f dB, bound %0.1f dB",
              c,
              bmj_tb_probe_hub::roundtrip_blocks[c],
              sqnr,
              p_sqnr,
              cfg.min_roundtrip_db
              ));
      if (bmj_tb_probe_hub::roundtrip_blocks[c] < 8)
        tb_error($sformatf(
                 "channel %0d: only %0d round-trip blocks", c, bmj_tb_probe_hub::roundtrip_blocks[c]
                 ));
      if (sqnr < cfg.min_roundtrip_db)
        tb_error($sformatf(
                 "channel %0d: round trip SQNR %0.1f dB below %0.1f", c, sqnr, cfg.min_roundtrip_db
                 ));
      if (p_sqnr < cfg.min_roundtrip_db)
        tb_error($sformatf(
                 "channel %0d: power SQNR %0.1f dB below %0.1f", c, p_sqnr, cfg.min_roundtrip_db));
    end
    command_line =
        $sformatf("python3 %s/dv/model/probe.py %s %0.2f", cfg.root, dump_path, cfg.min_sqnr_db);
    tb_info(command_line);
    status = $system(command_line);
    if (status != 0) tb_error($sformatf("probe check exited with %0d", status));
  endtask
endclass

// ----------------------------------------------------------------------------
// Scenario of the model, pattern or soft-symbol SNR
// ----------------------------------------------------------------------------
typedef struct {
  longint at;
  int     channel;
  int     kind;
  int     word;     // output word that leaves at the edge, snapshots only
  bit     clear;    // snapshot starts a window
  int     window;   // window that the snapshot ends, or -1
} timed_event_t;

class bmj_tb_test_scenario extends bmj_tb_test;
  bmj_tb_scenario    scenario;
  string             dump_paths  [NUM_CHANNELS_MAX];
  int                swaps_before[NUM_CHANNELS_MAX];
  longint            stream_start[NUM_CHANNELS_MAX];
  int                trace_count [NUM_CHANNELS_MAX];
  int                trace_word  [NUM_CHANNELS_MAX];
  timed_event_t      events      [               $];
  timed_event_t      unread      [               $];
  int                read_edges;
  bmj_tb_lock_check  lock;
  bmj_tb_drift_check drift;

  localparam int EVENT_MODE = 0;
  localparam int EVENT_COMMIT = 1;
  localparam int EVENT_SNAPSHOT = 2;
  localparam int EVENT_DBP_ON = 3;
  localparam int EVENT_DBP_SCALE = 4;
  localparam int EVENT_PILOT = 5;

  // Pilot unit: the gap of its decisions and the soft-symbol and pilot-mark
  // dumps that score.py checks against the model
  localparam int PILOT_GAP = 24;
  bit    pilot_on;
  string pilot_dump_paths[NUM_CHANNELS_MAX];

  // PILOT_STATUS read every few words of each channel, more often than the
  // shortest verify frame of 16 words, and the model's losses and locks
  // that bound the pilot counters
  localparam int PILOT_POLL_WORDS = 8;
  localparam int PILOT_POLL_CLOCKS = 4;
  int pilot_words;
  int next_pilot_poll[NUM_CHANNELS_MAX];
  int model_pilot_losses;
  int model_pilot_locks;

  // Backpropagation keys: the channel left without it, and the words from
  // which it turns on and from which XI is four times larger
  int plain_channel;
  int dbp_on;
  int dbp_scale;

  // Clocks between the streams of two channels, at least two APB transfers
  localparam int MIN_STAGGER = 4;

  function new(bmj_tb_env env);
    super.new(env);
  endfunction

  // Hooks for a test built on the scenario: the clocks from a channel's
  // first stream to the stream that is scored, extra timed commands, and
  // the commands of the test's own kinds
  virtual function longint replay_delay(int c);
    return 0;
  endfunction

  virtual function void add_test_events();
  endfunction

  virtual task run_test_event(timed_event_t item);
    tb_error($sformatf("timed command of unknown kind %0d", item.kind));
  endtask

  extern task finish_pilot();
  extern task poll_pilot_until(longint limit);
  extern task read_pilot_counters(int c);
  extern task check_foe_step(int c, int k);
  extern function int pilot_slot_origin(int c);
  extern function void check_pilot_status(int c, bit [31:0] status);

  task body();
    longint start;
    int     words;
    int     change;
    int     stagger;
    bit     pattern;
    scenario = new();
    if (cfg.scenario == "" || !scenario.load(cfg.scenario, cfg.fft_points)) begin
      tb_error("scenario could not be loaded");
      return;
    end
    words         = scenario.get("clocks");
    change        = scenario.get("mod_change_clock");
    plain_channel = scenario.get_or("dbp_plain_channel", -1);
    dbp_on        = scenario.get_or("dbp_on_clock", -1);
    dbp_scale     = scenario.get_or("dbp_scale_clock", -1);
    pattern       = scenario.get("pattern") == 1;
    pilot_on      = scenario.has("pilot_enable");

    // Reset every channel, program it, wait for its bank
    env.port_vif.cb.ch_rst_n <= '0;
    env.clocks(4);
    env.port_vif.cb.ch_rst_n <= '1;
    for (int c = 0; c < cfg.num_channels; c++) env.wait_out_of_reset(c);
    for (int c = 0; c < cfg.num_channels; c++) begin
      foreach (scenario.reg_keys[i]) begin
        bit [31:0] value;
        value = 32'(scenario.values[scenario.reg_keys[i]]);
        if (c == plain_channel && scenario.reg_keys[i] == "reg_DBP_CTRL") value = 0;
        env.apb.write(ch_addr(c, bmj_tb_scenario::reg_offset(scenario.reg_keys[i])), value);
      end
      if (pilot_on) program_pilot(c);
      command(c, CMD_COMMIT | CMD_APPLY);
    end
    for (int c = 0; c < cfg.num_channels; c++) begin
      wait_bank(c, clamp_disp(int'($signed(18'(scenario.get("reg_DISP"))))));
      command(c, CMD_SNAPSHOT);
      env.apb.read(ch_addr(c, CH_BANK_SWAPS), swaps_before[c]);
    end

    // Word 0 on the first word of a block. The streams of the channels start
    // a whole number of blocks apart, so that commands timed to the words of
    // one channel keep their exact edges without meeting those of another.
    stagger = cfg.block_clocks * ((MIN_STAGGER + cfg.block_clocks - 1) / cfg.block_clocks);
    start   = edge_now() + 4;
    while ((start - env.resets.release_sample[0]) % cfg.block_clocks != 0) start++;
    for (int c = 0; c < cfg.num_channels; c++) begin
      stream_start[c]         = start + stagger * c + replay_delay(c);
      env.adc[c].start_sample = start + stagger * c;
      env.adc[c].start_scenario(scenario);
      if (c == 0 && scenario.get("adc_source") == 1) env.adc[c].check_against_adc_hex(4);
      env.scoreboard[c].scenario   = scenario;
      env.scoreboard[c].pattern_on = pattern;
      if (!pattern) begin
        dump_paths[c] = $sformatf("%s/soft_ch%0d.txt", cfg.out_dir, c);
        env.scoreboard[c].open_dump(dump_paths[c]);
      end
      if (pilot_on) begin
        pilot_dump_paths[c] = $sformatf("%s/pilot_ch%0d.txt", cfg.out_dir, c);
        env.scoreboard[c].open_pilot_dump(pilot_dump_paths[c]);
      end
      tb_info($sformatf("channel %0d: word 0 at edge %0d", c, stream_start[c]));
    end

    // Timed commands: the modulation change, and the slip snapshots as the
    // window edges leave. A COMMIT is issued one clock after it completes,
    // so completing two clocks before the edge that samples word m makes
    // word m the first of the new set.
    events.delete();
    if (change >= 0) begin
      for (int c = 0; c < cfg.num_channels; c++) begin
        longint commit_edge;
        longint first_new;
        commit_edge = stream_start[c] + change - 2;
        first_new   = commit_edge + 2 - stream_start[c];
        while (first_new % cfg.block_clocks != 0) first_new++;
        add_event(stream_start[c] + change - 40, c, EVENT_MODE);
        add_event(commit_edge, c, EVENT_COMMIT);
        env.modulation_expect[c][stream_start[c]+first_new-1] = scenario.get("reg_MODE") & 1;
        env.modulation_expect[c][stream_start[c]+first_new]   = scenario.get("mod_after");
        if (first_new != change) begin
          tb_info($sformatf(
                  "channel %0d: modulation changes with word %0d, the model with word %0d",
                  c,
                  first_new,
                  change
                  ));
        end
      end
    end
    add_dbp_change(dbp_on, EVENT_DBP_ON);
    add_dbp_change(dbp_scale, EVENT_DBP_SCALE);
    if (pilot_on) begin
      add_pilot_changes();
      pilot_words        = words;
      model_pilot_losses = 0;
      model_pilot_locks  = 0;
      for (int p = 0; p < 2; p++) begin
        model_pilot_losses += scenario.get_model($sformatf("pilot_losses_%0d", p));
        if (scenario.get_model($sformatf("pilot_lock_word_%0d", p)) >= 0) model_pilot_locks++;
      end
      for (int c = 0; c < NUM_CHANNELS_MAX; c++) next_pilot_poll[c] = 0;
    end
    add_window_snapshots();
    add_test_events();
    if (cfg.slip_trace > 0) add_trace_snapshots(words);
    events.sort() with (item.at);
    if (scenario.has("lock_poll_words")) begin
      lock = new(cfg, scenario, env.apb, stream_start);
      for (int c = 0; c < cfg.num_channels; c++) env.scoreboard[c].lock = lock;
    end
    if (scenario.has("drift_settle_word")) begin
      bmj_tb_synth_model synth[NUM_CHANNELS_MAX];
      for (int c = 0; c < cfg.num_channels; c++) synth[c] = env.adc[c].synth;
      drift = new(cfg, scenario, env.apb, synth, stream_start);
    end

    // Counters are read between the timed writes, never later than the
    // next snapshot of the same channel. A read of FOE_STEP follows the
    // count in a scenario with a residual limit.
    unread.delete();
    for (int c = 0; c < NUM_CHANNELS_MAX; c++) begin
      trace_count[c] = 0;
      trace_word[c]  = 0;
    end
    read_edges = scenario.has("pilot_foe_limit") ? 6 : 4;
    if (pilot_on) read_edges += 4;
    foreach (events[i]) begin
      while (unread.size() > 0 && edge_now() + read_edges <= events[i].at)
        read_snapshot(unread.pop_front());
      if (lock != null) lock.poll_until(events[i].at - 2);
      if (drift != null) drift.poll_until(events[i].at - 2);
      poll_pilot_until(events[i].at - 2);
      if (events[i].kind == EVENT_SNAPSHOT) begin
        foreach (unread[j]) begin
          if (unread[j].channel == events[i].channel)
            tb_error($sformatf(
                     "channel %0d: snapshot at edge %0d overwrites one not yet read",
                     events[i].channel,
                     events[i].at
                     ));
        end
      end
      run_event(events[i]);
      if (events[i].kind == EVENT_SNAPSHOT) begin
        if (events[i].window >= 0 || cfg.slip_trace > 0) unread.push_back(events[i]);
      end
    end
    while (unread.size() > 0) read_snapshot(unread.pop_front());
    if (lock != null) lock.poll_until(-1);
    if (drift != null) drift.poll_until(-1);
    poll_pilot_until(-1);

    // Bank swaps of the same value during the pattern run
    while (!streams_done()) begin
      env.clocks(37);
      if (pattern) for (int c = 0; c < cfg.num_channels; c++) command(c, CMD_APPLY);
    end
  endtask

  // A backpropagation setting written before word m and committed two
  // clocks before the edge that samples it, as for the modulation change.
  // The write comes four clocks before the modulation's, and a COMMIT that
  // another change already makes at that edge is not issued twice.
  function void add_dbp_change(int m, int kind);
    if (m < 0) return;
    if (m % cfg.block_clocks != 0)
      tb_error($sformatf("backpropagation change at word %0d is not on a block boundary", m));
    if (kind == EVENT_DBP_SCALE) begin
      longint scaled;
      scaled = 4 * longint'(int'($signed(18'(scenario.get("reg_DBP_XI")))));
      if (scaled > DBP_XI_MOST || scaled < DBP_XI_LEAST)
        tb_error($sformatf("DBP_XI %0d out of range after scaling by four", scaled));
    end
    for (int c = 0; c < cfg.num_channels; c++) begin
      bit committed;
      if (c == plain_channel) continue;
      add_event(stream_start[c] + m - 44, c, kind);
      committed = 0;
      foreach (events[i])
      if (events[i].kind == EVENT_COMMIT && events[i].channel == c &&
            events[i].at == stream_start[c] + m - 2)
        committed = 1;
      if (!committed) add_event(stream_start[c] + m - 2, c, EVENT_COMMIT);
    end
  endfunction

  // Pilot registers of the settings from word 0
  task program_pilot(int c);
    env.apb.write(ch_addr(c, CH_PILOT_CTRL), scenario.pilot_ctrl(-1));
    for (int r = 0; r < 4; r++) begin
      env.apb.write(ch_addr(c, CH_PILOT_SEQ_OFFSETS[r]), 32'(scenario.get(
                    $sformatf("pilot_seq_x_%0d", r))));
      env.apb.write(ch_addr(c, CH_PILOT_SEQ_OFFSETS[4+r]), 32'(scenario.get(
                    $sformatf("pilot_seq_y_%0d", r))));
    end
  endtask

  // Words from a restart at which the pilot unit cannot have locked yet:
  // two gaps, a whole scan and the verify frame of the settings
  function int pilot_quiet_words(bit [31:0] ctrl);
    int spacing;
    spacing = pilot_spacing(ctrl);
    if (!ctrl[0]) return -1;
    return 2 * PILOT_GAP + (int'(ctrl[10:8]) + 1) * spacing * spacing + spacing - 1;
  endfunction

  // Each pilot setting change is written before word m and committed two
  // clocks before the edge that samples it, as for the backpropagation. A
  // restart word turns the masks off until the first possible lock.
  function void add_pilot_changes();
    int        spacing;
    bit [31:0] ctrl;
    ctrl    = scenario.pilot_ctrl(-1);
    spacing = pilot_spacing(ctrl);
    for (int c = 0; c < cfg.num_channels; c++) begin
      env.scoreboard[c].pilot_quiet.delete();
      add_pilot_quiet(c, 0, pilot_quiet_words(ctrl));
    end
    for (int i = 0; i < scenario.pilot_changes(); i++) begin
      int        m;
      bit [31:0] next;
      m    = scenario.get($sformatf("pilot_change_%0d_clock", i));
      next = scenario.pilot_ctrl(i);
      if (m % cfg.block_clocks != 0)
        tb_error($sformatf("pilot change at word %0d is not on a block boundary", m));
      if (pilot_spacing(next) != spacing) spacing = 0;
      for (int c = 0; c < cfg.num_channels; c++) begin
        bit committed;
        add_event(stream_start[c] + m - 48, c, EVENT_PILOT, i);
        committed = 0;
        foreach (events[j])
        if (events[j].kind == EVENT_COMMIT && events[j].channel == c &&
              events[j].at == stream_start[c] + m - 2)
          committed = 1;
        if (!committed) add_event(stream_start[c] + m - 2, c, EVENT_COMMIT);
        if (next != ctrl) add_pilot_quiet(c, m, pilot_quiet_words(next));
        else add_pilot_hold(c, m, i);
      end
      ctrl = next;
    end
    for (int c = 0; c < cfg.num_channels; c++) env.scoreboard[c].pilot_spacing_expect = spacing;
  endfunction

  // A COMMIT that leaves every pilot field as it was restarts nothing, so
  // where the model holds both outputs locked across it, both masks must
  // stay on every word from the two words before it to the next restart
  function void add_pilot_hold(int c, int m, int change);
    longint interval[2];
    int     last;
    last = scenario.get("clocks");
    for (int i = change + 1; i < scenario.pilot_changes(); i++) begin
      int next;
      next = scenario.get($sformatf("pilot_change_%0d_clock", i));
      if (scenario.pilot_ctrl(i) != scenario.pilot_ctrl(i - 1) && next < last) last = next;
    end
    for (int p = 0; p < 2; p++) begin
      int lock_word;
      lock_word = scenario.get_model($sformatf("pilot_lock_word_%0d", p));
      if (lock_word < 0 || lock_word >= m - 2 || scenario.get_model(
              $sformatf("pilot_losses_%0d", p)
          ) != 0) begin
        tb_error($sformatf(
                 "unchanged pilot COMMIT at word %0d, but the model's output %0d is not locked across it",
                 m,
                 p
                 ));
        return;
      end
    end
    interval[0] = stream_start[c] + m - 2 + cfg.latency;
    interval[1] = stream_start[c] + last + cfg.latency;
    env.scoreboard[c].pilot_hold.push_back(interval);
    tb_info($sformatf(
            "channel %0d: unchanged pilot COMMIT at word %0d, locked expected to word %0d",
            c,
            m,
            last - 1
            ));
  endfunction

  // Masks zero at the ports from the edge of word first to that of the first
  // possible lock, or to the next restart where pilot mode is off. A restart
  // ends the intervals of the settings before it.
  function void add_pilot_quiet(int c, int first, int words);
    longint from;
    longint interval[2];
    from = stream_start[c] + first + cfg.latency;
    foreach (env.scoreboard[c].pilot_quiet[i])
    if (env.scoreboard[c].pilot_quiet[i][1] > from) env.scoreboard[c].pilot_quiet[i][1] = from;
    interval[0] = from;
    interval[1] = words < 0 ? longint'(1) << 60 : from + longint'(words);
    env.scoreboard[c].pilot_quiet.push_back(interval);
  endfunction

  // First word from which the backpropagation settings change, or -1
  function int dbp_change_word();
    if (dbp_on >= 0 && dbp_scale >= 0) return dbp_on < dbp_scale ? dbp_on : dbp_scale;
    return dbp_on >= 0 ? dbp_on : dbp_scale;
  endfunction

  function bit streams_done();
    for (int c = 0; c < cfg.num_channels; c++) if (!env.adc[c].scenario_done()) return 0;
    return 1;
  endfunction

  function void add_event(longint at, int channel, int kind, int word = -1, bit clear = 0,
                          int window = -1);
    timed_event_t item;
    item.at      = at;
    item.channel = channel;
    item.kind    = kind;
    item.word    = word;
    item.clear   = clear;
    item.window  = window;
    events.push_back(item);
  endfunction

  // A word's slips are counted at the edge that samples it at the soft-symbol
  // ports. A SNAPSHOT with CLEAR completing at the edge that samples word
  // first starts the window's count with that word, and a SNAPSHOT
  // completing at the edge that samples word last + 1 holds words first to
  // last exactly. Adjacent windows share one SNAPSHOT with CLEAR.
  function void add_window_snapshots();
    int count;
    count = scenario.score_first.size();
    for (int k = 1; k < count; k++) begin
      if (scenario.score_first[k] <= scenario.score_last[k-1]) begin
        tb_error($sformatf(
                 "scoring windows %0d and %0d overlap, slips cannot be counted per window", k - 1, k
                 ));
        return;
      end
    end
    for (int c = 0; c < cfg.num_channels; c++) begin
      for (int k = 0; k < count; k++) begin
        int end_word;
        bit shared;
        end_word = scenario.score_last[k] + 1;
        shared   = k + 1 < count && scenario.score_first[k+1] == end_word;
        if (k == 0 || scenario.score_first[k] != scenario.score_last[k-1] + 1) begin
          add_event(stream_start[c] + scenario.score_first[k] + cfg.latency, c, EVENT_SNAPSHOT,
                    scenario.score_first[k], 1);
        end
        add_event(stream_start[c] + end_word + cfg.latency, c, EVENT_SNAPSHOT, end_word, shared, k);
      end
    end
  endfunction

  // Trace snapshots without CLEAR every few words, left out near any other
  // command so that every write and read keeps its slot
  function void add_trace_snapshots(int words);
    int added;
    added = 0;
    for (int word = cfg.slip_trace; word <= words + cfg.slip_trace; word += cfg.slip_trace) begin
      for (int c = 0; c < cfg.num_channels; c++) begin
        longint at;
        bit     free;
        at   = stream_start[c] + word + cfg.latency;
        free = 1;
        foreach (events[i]) begin
          if (events[i].at > at - 4 && events[i].at < at + 4) free = 0;
        end
        if (free) begin
          add_event(at, c, EVENT_SNAPSHOT, word);
          added++;
        end
      end
    end
    tb_info($sformatf("slip trace: %0d snapshots every %0d words", added, cfg.slip_trace));
  endfunction

  task run_event(timed_event_t item);
    bit [31:0] rdata;
    bit        error;
    bit [31:0] value;
    bit [ 7:0] offset;
    if (item.at < edge_now() + 2) begin
      tb_error($sformatf("timed command for edge %0d comes too late", item.at));
      return;
    end
    if (item.kind > EVENT_PILOT) begin
      run_test_event(item);
      return;
    end
    offset = CH_CMD;
    case (item.kind)
      EVENT_MODE: begin
        value  = 32'(scenario.get("mod_after"));
        offset = CH_MODE;
      end
      EVENT_DBP_ON: begin
        value  = 32'(scenario.get("reg_DBP_CTRL")) | 32'h1;
        offset = CH_DBP_CTRL;
      end
      EVENT_DBP_SCALE: begin
        value  = 32'(4 * int'($signed(18'(scenario.get("reg_DBP_XI")))));
        offset = CH_DBP_XI;
      end
      EVENT_PILOT: begin
        value  = scenario.pilot_ctrl(item.word);
        offset = CH_PILOT_CTRL;
      end
      EVENT_COMMIT: value = CMD_COMMIT;
      default:      value = item.clear ? (CMD_SNAPSHOT | CMD_CLEAR) : CMD_SNAPSHOT;
    endcase
    env.apb.access_at(item.at, 1, ch_addr(item.channel, offset), value, EXP_OK, rdata, error);
  endtask

  task read_snapshot(timed_event_t item);
    bit [31:0] value;
    int        c;
    int        k;
    c = item.channel;
    k = item.window;
    env.apb.read(ch_addr(c, CH_CYCLE_SLIPS), value);
    if (k >= 0 && scenario.has("pilot_foe_limit")) check_foe_step(c, k);
    if (pilot_on) read_pilot_counters(c);
    if (k >= 0) begin
      tb_info($sformatf(
              "channel %0d: window %0d (words %0d to %0d) counted %0d cycle slips, model %0d",
              c,
              k,
              scenario.score_first[k],
              scenario.score_last[k],
              value,
              scenario.get(
                  $sformatf("expect_slips_%0d", k)
              )
              ));
      if (dbp_change_word() >= 0 && scenario.score_first[k] >= dbp_change_word() && value != 0)
        tb_error($sformatf(
                 "channel %0d: %0d cycle slips in window %0d, after the backpropagation change at word %0d",
                 c,
                 value,
                 k,
                 dbp_change_word()
                 ));
      else if (scenario.get($sformatf("expect_slips_%0d", k)) == 0 && value != 0) begin
        tb_error($sformatf(
                 "channel %0d: %0d cycle slips in window %0d, the model counts none", c, value, k));
      end
    end
    if (cfg.slip_trace > 0 && int'(value) != trace_count[c] && item.word <= trace_word[c]) begin
      tb_info($sformatf(
              "channel %0d: %0d cycle slips before word %0d (slip trace)",
              c,
              int'(value) - trace_count[c],
              item.word
              ));
    end else if (cfg.slip_trace > 0 && int'(value) != trace_count[c]) begin
      tb_info($sformatf(
              "channel %0d: %0d cycle slips in words %0d to %0d (slip trace)",
              c,
              int'(value) - trace_count[c],
              trace_word[c],
              item.word - 1
              ));
    end
    trace_count[c] = item.clear ? 0 : int'(value);
    trace_word[c]  = item.word;
  endtask

  task finish();
    for (int c = 0; c < cfg.num_channels; c++) begin
      env.scoreboard[c].close_dump();
      if (env.scoreboard[c].dump_lines != scenario.get(
              "clocks"
          ) && !env.scoreboard[c].pattern_on) begin
        tb_error($sformatf(
                 "channel %0d: %0d soft-symbol words, scenario has %0d",
                 c,
                 env.scoreboard[c].dump_lines,
                 scenario.get(
                     "clocks"
                 )
                 ));
      end
    end
    if (scenario.get("mod_change_clock") >= 0 && env.modulation_checked == 0)
      tb_error("modulation change not observed");
    if (dbp_change_word() >= 0) begin
      int after;
      after = 0;
      foreach (scenario.score_first[k]) if (scenario.score_first[k] >= dbp_change_word()) after++;
      tb_info($sformatf(
              "backpropagation change from word %0d, %0d scoring windows after it",
              dbp_change_word(),
              after
              ));
      if (after == 0) tb_error("no scoring window after the backpropagation change");
    end
    if (lock != null) lock.report();
    if (drift != null) drift.report();

    // Counters after the run
    for (int c = 0; c < cfg.num_channels; c++) begin
      bit [31:0] swaps;
      bit [31:0] slips;
      command(c, CMD_SNAPSHOT);
      env.apb.read(ch_addr(c, CH_BANK_SWAPS), swaps);
      env.apb.read(ch_addr(c, CH_CYCLE_SLIPS), slips);
      // The window snapshots clear the counters, so these are counts since
      // the last window began, or since the start without windows
      tb_info($sformatf(
              "channel %0d: bank swap counter %0d (%0d before the run), cycle slip counter %0d",
              c,
              swaps,
              swaps_before[c],
              slips
              ));
      if (env.scoreboard[c].pattern_on && swaps <= swaps_before[c])
        tb_error($sformatf("channel %0d: no bank swap during the pattern run", c));

      // The whole-run count is compared in the pattern scenario only, where
      // the equalizer has nothing to acquire
      if (env.scoreboard[c].pattern_on) begin
        if (slips != 32'(scenario.get("expect_slips_run"))) begin
          tb_error($sformatf(
                   "channel %0d: %0d cycle slips over the run, model counted %0d",
                   c,
                   slips,
                   scenario.get(
                       "expect_slips_run"
                   )
                   ));
        end
      end
    end

    // Soft symbols against the model
    for (int c = 0; c < cfg.num_channels; c++) begin
      if (!env.scoreboard[c].pattern_on) begin
        string command_line;
        int    status;
        command_line =
            $sformatf("python3 %s/dv/model/score.py %s %s", cfg.root, dump_paths[c], cfg.scenario);
        if (plain_channel >= 0) command_line = $sformatf("%s %0d", command_line, c);
        tb_info(command_line);
        status = $system(command_line);
        if (status != 0) tb_error($sformatf("channel %0d: score.py exited with %0d", c, status));
      end
    end

    if (pilot_on) finish_pilot();
    for (int c = 0; c < cfg.num_channels; c++) begin
      if (env.scoreboard[c].pilot_hold.size() == 0) continue;
      tb_info($sformatf(
              "channel %0d: %0d words checked locked after unchanged pilot COMMITs",
              c,
              env.scoreboard[c].pilot_hold_words
              ));
      if (env.scoreboard[c].pilot_hold_words == 0)
        tb_error($sformatf("channel %0d: no word checked after an unchanged pilot COMMIT", c));
    end

    // Gain of backpropagation over the plain channel, design against model
    if (plain_channel >= 0) begin
      string command_line;
      int    status;
      if (plain_channel >= cfg.num_channels) begin
        tb_error($sformatf("plain channel %0d is not in the build", plain_channel));
        return;
      end
      command_line =
          $sformatf("python3 %s/dv/model/score.py --gain %s", cfg.root, dump_paths[plain_channel]);
      for (int c = 0; c < cfg.num_channels; c++)
      if (c != plain_channel) command_line = {command_line, " ", dump_paths[c]};
      command_line = {command_line, " ", cfg.scenario};
      tb_info(command_line);
      status = $system(command_line);
      if (status != 0) tb_error($sformatf("score.py --gain exited with %0d", status));
    end
  endtask
endclass

// Pilot results at the end of a scenario: the status of the last word at the
// ports and the events against the model, and the marks against the model's
// transmitter in score.py
task bmj_tb_test_scenario::finish_pilot();
  bit [31:0] irq2;
  bit [31:0] status;
  int        losses;
  int        locks;
  env.apb.read(REG_IRQ2_STATUS, irq2);
  for (int c = 0; c < cfg.num_channels; c++) begin
    string command_line;
    int    status_code;
    env.scoreboard[c].close_pilot_dump();
    losses = 0;
    locks  = 0;
    for (int p = 0; p < 2; p++) begin
      losses += scenario.get_model($sformatf("pilot_losses_%0d", p));
      if (scenario.get_model($sformatf("pilot_lock_word_%0d", p)) >= 0) locks++;
    end
    tb_info($sformatf(
            "channel %0d: IRQ2 events 0x%01h, model locks %0d of 2 with %0d losses",
            c,
            irq2[8*c+:3],
            locks,
            losses
            ));
    if (irq2[8*c+PILOT_EVENT_LOCK] != (locks > 0))
      tb_error($sformatf(
               "channel %0d: pilot lock event %0d, model locks %0d outputs",
               c,
               irq2[8*c+PILOT_EVENT_LOCK],
               locks
               ));
    if (irq2[8*c+PILOT_EVENT_LOSS] != (losses > 0))
      tb_error($sformatf(
               "channel %0d: pilot loss event %0d, model loses lock %0d times",
               c,
               irq2[8*c+PILOT_EVENT_LOSS],
               losses
               ));
    env.apb.read(ch_addr(c, CH_PILOT_STATUS), status);
    check_pilot_status(c, status);
    read_pilot_counters(c);
    command_line = $sformatf(
        "python3 %s/dv/model/score.py --pilot %s %s %s",
        cfg.root,
        pilot_dump_paths[c],
        dump_paths[c],
        cfg.scenario
    );
    tb_info(command_line);
    status_code = $system(command_line);
    if (status_code != 0)
      tb_error($sformatf("channel %0d: score.py --pilot exited with %0d", c, status_code));
  end
endtask

// PILOT_STATUS of each channel once the word PILOT_POLL_WORDS after the
// last read is at the ports, as long as the read ends before edge limit
task bmj_tb_test_scenario::poll_pilot_until(longint limit);
  if (!pilot_on) return;
  forever begin
    int            c;
    longint        due;
    bit     [31:0] value;
    c   = 0;
    due = -1;
    for (int k = 0; k < cfg.num_channels; k++) begin
      longint at;
      at = stream_start[k] + longint'(cfg.latency + next_pilot_poll[k]);
      if (next_pilot_poll[k] < pilot_words && (due < 0 || at < due)) begin
        c   = k;
        due = at;
      end
    end
    if (due < 0) return;
    if (limit >= 0 && (due > limit - longint'(PILOT_POLL_CLOCKS)
        || edge_now() > limit - longint'(PILOT_POLL_CLOCKS)))
      return;
    while (edge_now() < due) @(env.apb.vif.cb);
    env.apb.read(ch_addr(c, CH_PILOT_STATUS), value);
    next_pilot_poll[c] = int'(edge_now() - stream_start[c]) - cfg.latency + PILOT_POLL_WORDS;
  end
endtask

// Pilot counter snapshots: no loss where the model loses no lock, and no
// pilot error where the model never locks
task bmj_tb_test_scenario::read_pilot_counters(int c);
  bit [31:0] errors;
  bit [31:0] losses;
  env.apb.read(ch_addr(c, CH_PILOT_ERRORS), errors);
  env.apb.read(ch_addr(c, CH_LOCK_LOSSES), losses);
  if (model_pilot_losses == 0 && losses != 0)
    tb_error($sformatf("channel %0d: LOCK_LOSSES %0d, the model loses no lock", c, losses));
  if (model_pilot_locks == 0 && errors != 0)
    tb_error($sformatf("channel %0d: PILOT_ERRORS %0d, the model never locks", c, errors));
endtask

// FOE_STEP within the residual that the pilot unit is specified for, read
// shortly after the end of scoring window k
task bmj_tb_test_scenario::check_foe_step(int c, int k);
  bit [31:0] value;
  int        step;
  env.apb.read(ch_addr(c, CH_FOE_STEP), value);
  step = int'($signed(value[15:0]));
  tb_info($sformatf(
          "channel %0d: FOE_STEP %0d after window %0d, offset %0d, limit %0d",
          c,
          step,
          k,
          scenario.get(
              "pilot_foe_step"
          ),
          scenario.get(
              "pilot_foe_limit"
          )
          ));
  if (step - scenario.get(
          "pilot_foe_step"
      ) > scenario.get(
          "pilot_foe_limit"
      ) || scenario.get(
          "pilot_foe_step"
      ) - step > scenario.get(
          "pilot_foe_limit"
      ))
    tb_error($sformatf(
             "channel %0d: FOE_STEP %0d, offset %0d, beyond the specified residual %0d",
             c,
             step,
             scenario.get(
                 "pilot_foe_step"
             ),
             scenario.get(
                 "pilot_foe_limit"
             )
             ));
endtask

// Channel word of stream word 0 plus the unit's word offset U, the origin of
// the slots that PILOT_STATUS.SHIFT refers to
function int bmj_tb_test_scenario::pilot_slot_origin(int c);
  int unit_offset;
  unit_offset = cfg.latency - LAT_PILOT - LAT_BPS - LAT_FEC;
  return int'(stream_start[c] - env.resets.release_sample[c]) + unit_offset;
endfunction

// PILOT_STATUS of the last word against the model's state at the end of
// the run: the state, and in VERIFY or LOCKED the candidate with its shift
// moved from the model's slots to the channel's
function void bmj_tb_test_scenario::check_pilot_status(int c, bit [31:0] status);
  bit [31:0] ctrl;
  int        spacing;
  ctrl = scenario.pilot_changes() > 0 ? scenario.pilot_ctrl(scenario.pilot_changes() - 1) :
      scenario.pilot_ctrl(-1);
  spacing = pilot_spacing(ctrl);
  for (int p = 0; p < 2; p++) begin
    int        position;
    int        shift;
    int        sequence_id;
    bit [15:0] half;
    half        = status[16*p+:16];
    position    = scenario.get_model($sformatf("pilot_position_%0d", p));
    shift       = scenario.get_model($sformatf("pilot_shift_%0d", p));
    sequence_id = scenario.get_model($sformatf("pilot_sequence_%0d", p));
    tb_info($sformatf(
            "channel %0d: %s pilot state %0d position %0d shift %0d sequence %0d, model position %0d shift %0d sequence %0d",
            c,
            p == 0 ? "X" : "Y",
            half[1:0],
            half[9:4],
            half[15:10],
            half[2],
            position,
            shift,
            sequence_id
            ));
    if (position < 0) begin
      if (half[1:0] == 2'(PILOT_STATE_LOCKED))
        tb_error($sformatf(
                 "channel %0d: %s locked at the end, the model is not", c, p == 0 ? "X" : "Y"));
      continue;
    end
    shift = ((shift - pilot_slot_origin(c) * (64 / spacing)) % 64 + 64) % 64;
    if (half[1:0] != 2'(PILOT_STATE_LOCKED) || int'(half[9:4]) != position ||
        int'(half[15:10]) != shift || int'(half[2]) != sequence_id)
      tb_error($sformatf(
               "channel %0d: %s PILOT_STATUS 0x%04h, model locked at position %0d shift %0d sequence %0d",
               c,
               p == 0 ? "X" : "Y",
               half,
               position,
               shift,
               sequence_id
               ));
  end
endfunction

function automatic bmj_tb_test create_test(string name, bmj_tb_env env);
  bmj_tb_test_latency       latency;
  bmj_tb_test_apb_regs      apb_regs;
  bmj_tb_test_random        random;
  bmj_tb_test_channel_reset channel_reset;
  bmj_tb_test_global_reset  global_reset;
  bmj_tb_test_unity         unity;
  bmj_tb_test_scenario      scenario;
  case (name)
    "latency": begin
      latency = new(env);
      return latency;
    end
    "apb_regs": begin
      apb_regs = new(env);
      return apb_regs;
    end
    "random": begin
      random = new(env);
      return random;
    end
    "channel_reset": begin
      channel_reset = new(env);
      return channel_reset;
    end
    "global_reset": begin
      global_reset = new(env);
      return global_reset;
    end
    "unity": begin
      unity = new(env);
      return unity;
    end
    "scenario": begin
      scenario = new(env);
      return scenario;
    end
    default: return null;
  endcase
endfunction
