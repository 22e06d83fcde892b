// ============================================================================
// bmj_tb_tests_est.svh
// Dispersion sweeps started by software under traffic
// ============================================================================

// One register read with the edge at which it completed
typedef struct {
  longint    at;
  bit [11:0] address;
  bit [31:0] value;
} timed_read_t;

// A snapshot as the capture must have taken it, and the sweep's result
typedef struct {
  int     channel;
  longint first_tap;  // sample of the first captured word at the ADC interface output
  longint last_tap;
  longint done_edge;  // edge at which the result registers change
  int     disp;
  int     cost;
  int     freq;
  int     cycles;
  int     ovf;
  bit     found;
} sweep_record_t;

class bmj_tb_test_est_base extends bmj_tb_test;
  bmj_tb_scenario scenario;
  longint         stream_start[NUM_CHANNELS_MAX];
  int             applied;
  int             sweeps_run;

  // Drain after an abort and bound on the passes, from the estimator section
  // of the datapath specification
  localparam int SWEEP_LIMIT = 333000;
  localparam int CAPTURE_WORDS = 64;
  localparam int SNAPSHOT_SAMPLES = CAPTURE_WORDS * LANES;

  // Grant to the first requesting channel follows the request within this
  // many clocks when the engine is free; not stated by the specification
  localparam int GRANT_SLACK = 16;

  function new(bmj_tb_env env);
    super.new(env);
  endfunction

  function int drain_clocks();
    return cfg.fft_points == LARGE_FFT_POINTS ? 89 : 61;
  endfunction

  // Clocks of the snapshot pass and of every trial with an unclipped fine pass
  function int passes_clocks();
    int rows;
    int coarse;
    int fine;
    rows   = 2 * (2 * SNAPSHOT_SAMPLES / cfg.fft_points - 1) * cfg.fft_points / 32;
    coarse = 2 * cfg.disp_max / 500 + 1;
    fine   = 2 * 500 / 20 + 1;
    return rows * (1 + coarse + fine);
  endfunction

  task timed_read(bit [11:0] address, output timed_read_t item, input expect_e expectation = EXP_OK);
    bit [31:0] rdata;
    bit        error;
    longint    done_edge;
    env.apb.access(0, address, 0, 4'h0, expectation, rdata, error, done_edge);
    item.at      = done_edge;
    item.address = address;
    item.value   = rdata;
  endtask

  // Scenario traffic on every channel with its registers, the live bank valid
  task setup_scenario();
    int stagger;
    longint start;
    scenario = new();
    if (cfg.scenario == "" || !scenario.load(cfg.scenario, cfg.fft_points)) begin
      tb_error("scenario could not be loaded");
      return;
    end
    applied = int'($signed(18'(scenario.get("reg_DISP"))));
    for (int c = 0; c < cfg.num_channels; c++) begin
      foreach (scenario.reg_keys[i]) begin
        env.apb.write(ch_addr(c, bmj_tb_scenario::reg_offset(scenario.reg_keys[i])),
                      32'(scenario.values[scenario.reg_keys[i]]));
      end
      command(c, CMD_COMMIT | CMD_APPLY);
    end
    for (int c = 0; c < cfg.num_channels; c++) wait_bank(c, clamp_disp(applied));

    stagger = cfg.block_clocks * ((4 + cfg.block_clocks - 1) / cfg.block_clocks);
    start   = edge_now() + 4;
    for (int c = 0; c < cfg.num_channels; c++) begin
      stream_start[c]         = start + stagger * c;
      env.adc[c].start_sample = stream_start[c];
      env.adc[c].start_scenario(scenario);
    end
  endtask

  // Random tagged traffic once a channel's scenario words are used up
  function void continue_traffic();
    for (int c = 0; c < cfg.num_channels; c++) begin
      if (env.adc[c].scenario_done()) env.adc[c].start_random(0.2, 60);
    end
  endfunction

  // SWEEP_START completing at edge at, with one word dropped at the port a
  // few clocks later, so the capture restarts on a known word
  task start_sweep(int c, longint at, output longint gap_sample);
    bit [31:0] rdata;
    bit        error;
    gap_sample = at + 12;
    env.adc[c].drop_at[gap_sample] = 1;
    bmj_tb_probe_hub::tap_from[c] = at;
    bmj_tb_probe_hub::tap_until[c] = at + 200;
    bmj_tb_probe_hub::tap_on[c] = 1;
    env.apb.access_at(at, 1, ch_addr(c, CH_CMD), CMD_SWEEP_START, EXP_OK, rdata, error);
  endtask

  // The capture takes the 64 valid words that follow the dropped one at the
  // ADC interface output
  function void locate_snapshot(int c, longint gap_sample, ref sweep_record_t record);
    longint tap;
    record.channel = c;
    record.found   = 0;
    tap            = gap_sample + LAT_ADC_IF;
    if (!bmj_tb_probe_hub::taps[c].exists(tap) || bmj_tb_probe_hub::taps[c][tap].valid) begin
      tb_error($sformatf("channel %0d: dropped word not seen invalid at the ADC interface at %0d", c, tap));
      return;
    end
    for (int k = 1; k <= CAPTURE_WORDS; k++) begin
      if (!bmj_tb_probe_hub::taps[c].exists(tap + k) || !bmj_tb_probe_hub::taps[c][tap+k].valid) begin
        tb_error($sformatf("channel %0d: tap word %0d after the dropped one is not valid", c, k));
        return;
      end
    end
    record.first_tap = tap + 1;
    record.last_tap  = tap + CAPTURE_WORDS;
    record.found     = 1;
  endfunction

  function string dump_snapshot(sweep_record_t record, int index);
    string path;
    int    fd;
    path = $sformatf("%s/snapshot_ch%0d_%0d.txt", cfg.out_dir, record.channel, index);
    fd   = $fopen(path, "w");
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return path;
    end
    for (longint s = record.first_tap; s <= record.last_tap; s++) begin
      bmj_tb_tap_word word;
      string          line;
      word = bmj_tb_probe_hub::taps[record.channel][s];
      line = "";
      for (int l = 0; l < LANES; l++) begin
        line = {
          line,
          $sformatf(
              "%0d %0d %0d %0d ",
              int'(word.x[l].re),
              int'(word.x[l].im),
              int'(word.y[l].re),
              int'(word.y[l].im)
          )
        };
      end
      $fdisplay(fd, "%s", line);
    end
    $fclose(fd);
    return path;
  endfunction

  task read_results(int c, ref sweep_record_t record);
    bit [31:0] value;
    bit [31:0] status;
    env.apb.read(ch_addr(c, CH_EST_DISP), value);
    record.disp = int'($signed(value));
    env.apb.read(ch_addr(c, CH_EST_COST), value);
    record.cost = int'(value);
    env.apb.read(ch_addr(c, CH_EST_FREQ), value);
    record.freq = int'($signed(value));
    env.apb.read(ch_addr(c, CH_EST_CYCLES), value);
    record.cycles = int'(value);
    env.apb.read(ch_addr(c, CH_EST_OVF), value);
    record.ovf = int'(value);
    env.apb.read(ch_addr(c, CH_EST_STATUS), status);
    if (status[0]) tb_error($sformatf("channel %0d: EST_STATUS.BUSY after the result", c));
    if (status[2] != (value[15:0] != 0) || status[3] != (value[31:16] != 0))
      tb_error($sformatf(
               "channel %0d: EST_STATUS 0x%0h does not match EST_OVF 0x%08h", c, status, value));
  endtask

  // Result against the applied value and the model on the captured snapshot,
  // and the sweep's clock count against the passes and the edges seen
  function void check_result(sweep_record_t record);
    string path;
    string command_line;
    int    status;
    int    window;
    sweeps_run++;
    tb_info($sformatf(
            "channel %0d: sweep result %0d ps/nm, cost %0d, offset %0d, %0d clocks, EST_OVF 0x%08h, written at edge %0d",
            record.channel,
            record.disp,
            record.cost,
            record.freq,
            record.cycles,
            record.ovf,
            record.done_edge
            ));
    window = int'(record.done_edge - record.last_tap);
    if (record.cycles > SWEEP_LIMIT)
      tb_error($sformatf("channel %0d: sweep of %0d clocks, limit %0d", record.channel, record.cycles,
                         SWEEP_LIMIT));
    if (record.cycles < passes_clocks())
      tb_error($sformatf(
               "channel %0d: EST_CYCLES %0d below the %0d clocks of the passes alone",
               record.channel,
               record.cycles,
               passes_clocks()
               ));
    if (record.cycles > window)
      tb_error($sformatf(
               "channel %0d: EST_CYCLES %0d longer than the %0d clocks from the last captured word to the result",
               record.channel,
               record.cycles,
               window
               ));
    if (!record.found) return;
    path = dump_snapshot(record, sweeps_run);
    command_line = $sformatf(
        "python3 %s/dv/tb/sweep_check.py %s --points %0d --disp-max %0d --applied %0d --disp %0d --freq %0d --cost %0d",
        cfg.root,
        path,
        cfg.fft_points,
        cfg.disp_max,
        applied,
        record.disp,
        record.freq,
        record.cost
    );
    tb_info(command_line);
    status = $system(command_line);
    if (status != 0)
      tb_error($sformatf("channel %0d: sweep_check.py exited with %0d", record.channel, status));
    else env.coverage.sweep_cg.sample(SWEEP_RESULT_CHECKED);
  endfunction

  // Software applies the result, and the live path takes it
  task apply_result(sweep_record_t record);
    env.apb.write(ch_addr(record.channel, CH_DISP), 32'(record.disp));
    command(record.channel, CMD_APPLY);
    wait_bank(record.channel, clamp_disp(record.disp));
    env.coverage.sweep_cg.sample(SWEEP_RESULT_APPLIED);
  endtask

  task body();
  endtask

  task finish();
    measure_latency();
    if (sweeps_run == 0) tb_error("no sweep result was checked");
  endtask
endclass

// ----------------------------------------------------------------------------
// One sweep: BUSY, START while pending, result, interrupt, cycles, APPLY
// ----------------------------------------------------------------------------
class bmj_tb_test_sweep extends bmj_tb_test_est_base;
  function new(bmj_tb_env env);
    super.new(env);
  endfunction

  task body();
    int            c;
    int            bit_done;
    longint        start_edge;
    longint        gap_sample;
    longint        irq_sample;
    longint        limit;
    timed_read_t   reads        [$];
    timed_read_t   item;
    sweep_record_t record;
    bit     [31:0] value;
    bit     [31:0] old_disp;

    c        = 0;
    bit_done = 8 * c + 7;
    setup_scenario();
    env.apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    env.apb.write(REG_IRQ_ENABLE, 32'(1) << bit_done);
    env.apb.read(ch_addr(c, CH_EST_DISP), old_disp);

    // Start once the gain loop has settled on the scenario's words
    start_edge = stream_start[c] + 400;
    start_sweep(c, start_edge, gap_sample);
    env.irq_rises.delete();
    env.irq_falls.delete();

    // A second start while the first is pending is refused
    timed_read(ch_addr(c, CH_EST_STATUS), item);
    reads.push_back(item);
    if (!item.value[0]) tb_error($sformatf("channel %0d: BUSY low after SWEEP_START", c));
    command(c, CMD_SWEEP_START);
    env.clocks(2);
    env.apb.read(ch_addr(c, CH_EST_STATUS), value);
    if (!value[1]) tb_error($sformatf("channel %0d: START_ERROR not set by a start while busy", c));
    if (!value[0]) tb_error($sformatf("channel %0d: BUSY low after a refused start", c));
    env.apb.write(ch_addr(c, CH_EST_STATUS), 32'h2);
    env.apb.read(ch_addr(c, CH_EST_STATUS), value);
    if (value[1]) tb_error($sformatf("channel %0d: START_ERROR not cleared by a write of one", c));

    // Poll until a few clocks after the interrupt
    irq_sample = -1;
    limit = edge_now() + 2 * SWEEP_LIMIT;
    while (edge_now() < limit) begin
      continue_traffic();
      timed_read(ch_addr(c, CH_EST_STATUS), item);
      reads.push_back(item);
      timed_read(ch_addr(c, CH_EST_DISP), item);
      reads.push_back(item);
      timed_read(REG_IRQ_STATUS, item);
      reads.push_back(item);
      if (irq_sample < 0 && env.irq_rises.size() > 0) irq_sample = env.irq_rises[0];
      if (irq_sample >= 0 && edge_now() > irq_sample + 8) break;
    end
    if (irq_sample < 0) begin
      tb_error($sformatf("channel %0d: no sweep result within %0d clocks", c, 2 * SWEEP_LIMIT));
      return;
    end
    read_results(c, record);
    record.done_edge = irq_sample - 2;
    locate_snapshot(c, gap_sample, record);

    // The result registers change at the edge that starts the clock of event
    // 7. The event sets its status bit at the end of that clock, and irq
    // rises with the bit. BUSY falls one clock after the result registers.
    foreach (reads[i]) begin
      bit visible;
      visible = reads[i].at > record.done_edge;
      case (reads[i].address[7:0])
        CH_EST_STATUS: begin
          if (reads[i].value[0] != (reads[i].at <= record.done_edge + 1))
            tb_error($sformatf(
                     "EST_STATUS 0x%0h read at edge %0d, result interrupt seen at %0d",
                     reads[i].value,
                     reads[i].at,
                     irq_sample
                     ));
        end
        CH_EST_DISP: begin
          if (!visible && reads[i].value != old_disp)
            tb_error($sformatf("EST_DISP changed to %0d at edge %0d before the result",
                               int'($signed(reads[i].value)), reads[i].at));
          if (visible && int'($signed(reads[i].value)) != record.disp)
            tb_error($sformatf("EST_DISP %0d at edge %0d, final %0d",
                               int'($signed(reads[i].value)), reads[i].at, record.disp));
        end
        default: begin
          if (reads[i].value[bit_done] != (reads[i].at >= irq_sample))
            tb_error($sformatf(
                     "IRQ_STATUS 0x%08h read at edge %0d, result interrupt seen at %0d",
                     reads[i].value,
                     reads[i].at,
                     irq_sample
                     ));
        end
      endcase
    end
    tb_info($sformatf("channel %0d: %0d reads during the sweep checked against the result edge", c,
                      reads.size()));
    check_result(record);

    // Write one to clear drops the line
    env.apb.write(REG_IRQ_STATUS, 32'(1) << bit_done);
    env.clocks(2);
    if (env.irq_level) tb_error("irq still high after the result event was cleared");
    env.apb.read(REG_IRQ_STATUS, value);
    if (value[bit_done]) tb_error("result event still set after its clear");

    // The other channels ran no sweep
    for (int other = 0; other < cfg.num_channels; other++) begin
      if (other == c) continue;
      env.apb.read(ch_addr(other, CH_EST_CYCLES), value);
      if (value != 0) tb_error($sformatf("channel %0d: EST_CYCLES %0d without a sweep", other, value));
    end
    apply_result(record);
    env.clocks(2 * cfg.latency);
  endtask
endclass

// ----------------------------------------------------------------------------
// Every channel requests while one resets; grant order and bound
// ----------------------------------------------------------------------------
class bmj_tb_test_sweep_all extends bmj_tb_test_est_base;
  function new(bmj_tb_env env);
    super.new(env);
  endfunction

  task body();
    int            reset_channel;
    longint        start_edge;
    longint        gap_sample   [NUM_CHANNELS_MAX];
    longint        restart_gap;
    sweep_record_t records      [NUM_CHANNELS_MAX];
    bit            done         [NUM_CHANNELS_MAX];
    int            order        [$];
    longint        limit;
    int            longest;
    bit     [31:0] enable;
    bit     [31:0] value;

    reset_channel = cfg.num_channels - 1;
    setup_scenario();
    enable = 0;
    for (int c = 0; c < cfg.num_channels; c++) enable[8*c+7] = 1;
    env.apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    env.apb.write(REG_IRQ_ENABLE, enable);

    // Every channel starts, two clocks apart
    start_edge = stream_start[cfg.num_channels-1] + 400;
    for (int c = 0; c < cfg.num_channels; c++) begin
      start_sweep(c, start_edge + 2 * c, gap_sample[c]);
      done[c] = 0;
    end
    env.irq_rises.delete();

    // Reset one channel while its request waits behind the first sweep
    env.clocks(int'(start_edge + 200 - edge_now()));
    env.port_vif.cb.ch_rst_n[reset_channel] <= 1'b0;
    env.clocks(12);
    env.apb.read(ch_addr(reset_channel, CH_EST_STATUS), value, EXP_ERR);
    env.clocks(20);
    env.port_vif.cb.ch_rst_n[reset_channel] <= 1'b1;
    env.wait_out_of_reset(reset_channel);
    env.clocks(4);
    env.apb.read(ch_addr(reset_channel, CH_EST_STATUS), value);
    if (value[0]) tb_error($sformatf("channel %0d: BUSY after a reset dropped its request", reset_channel));
    else env.coverage.sweep_cg.sample(SWEEP_REQUEST_DROPPED);

    // The reset channel asks again
    start_sweep(reset_channel, edge_now() + 40, restart_gap);
    gap_sample[reset_channel] = restart_gap;

    // Each rise of irq is one result; its bit is cleared at once
    limit = edge_now() + longint'(cfg.num_channels + 1) * SWEEP_LIMIT;
    while (order.size() < cfg.num_channels && edge_now() < limit) begin
      continue_traffic();
      env.clocks(16);
      if (env.irq_rises.size() > 0) begin
        longint rise;
        rise = env.irq_rises.pop_front();
        env.apb.read(REG_IRQ_STATUS, value);
        for (int c = 0; c < cfg.num_channels; c++) begin
          if (!value[8*c+7]) continue;
          if (done[c]) tb_error($sformatf("channel %0d: a second result", c));
          done[c] = 1;
          order.push_back(c);
          records[c].done_edge = rise - 2;
          env.apb.write(REG_IRQ_STATUS, 32'(1) << (8 * c + 7));
          tb_info($sformatf("channel %0d: result written at edge %0d", c, rise - 2));
        end
      end
    end
    if (order.size() < cfg.num_channels) begin
      tb_error($sformatf("only %0d of %0d sweeps ended", order.size(), cfg.num_channels));
      return;
    end

    // Results against the model
    longest = 0;
    for (int c = 0; c < cfg.num_channels; c++) begin
      longint done_edge;
      done_edge = records[c].done_edge;
      read_results(c, records[c]);
      records[c].done_edge = done_edge;
      locate_snapshot(c, gap_sample[c], records[c]);
      check_result(records[c]);
      if (records[c].cycles > longest) longest = records[c].cycles;
    end

    // Round robin from the channel after the last granted, among the
    // channels whose capture had ended when the engine was handed on, and
    // no channel waits for more than NUM_CHANNELS - 1 other sweeps
    for (int k = 1; k < order.size(); k++) begin
      int     previous;
      int     expected;
      longint handed;
      previous = order[k-1];
      handed   = records[previous].done_edge + 2;
      expected = -1;
      for (int step = 1; step <= cfg.num_channels && expected < 0; step++) begin
        int c;
        c = (previous + step) % cfg.num_channels;
        if (done[c] && records[c].done_edge > records[previous].done_edge &&
            records[c].last_tap < handed)
          expected = c;
      end
      if (expected >= 0 && order[k] != expected)
        tb_error($sformatf("sweep %0d went to channel %0d, round robin after %0d gives %0d", k,
                           order[k], previous, expected));
    end
    for (int c = 0; c < cfg.num_channels; c++) begin
      int     others;
      longint bound;
      others = 0;
      foreach (order[k]) begin
        int o;
        o = order[k];
        if (o != c && records[o].done_edge > records[c].last_tap &&
            records[o].done_edge < records[c].done_edge)
          others++;
      end
      bound = longint'(cfg.num_channels - 1) * (longest + drain_clocks() + 2) + 1 + longest +
          GRANT_SLACK;
      tb_info($sformatf(
              "channel %0d: waited for %0d other sweeps, result %0d clocks after its capture (bound %0d)",
              c,
              others,
              records[c].done_edge - records[c].last_tap,
              bound
              ));
      if (others > 0) env.coverage.sweep_cg.sample(SWEEP_RESULT_AFTER_WAIT);
      if (others > cfg.num_channels - 1)
        tb_error($sformatf("channel %0d waited for %0d other sweeps", c, others));
      if (records[c].done_edge - records[c].last_tap > bound)
        tb_error($sformatf("channel %0d: result later than the grant bound", c));
    end
    apply_result(records[0]);
    env.clocks(2 * cfg.latency);
  endtask
endclass

function automatic bmj_tb_test create_est_test(string name, bmj_tb_env env);
  bmj_tb_test_sweep     sweep;
  bmj_tb_test_sweep_all sweep_all;
  bmj_tb_test_stats     stats;
  bmj_tb_test_slips     slips;
  case (name)
    "stats": begin
      stats = new(env);
      return stats;
    end
    "slips": begin
      slips = new(env);
      return slips;
    end
    "sweep": begin
      sweep = new(env);
      return sweep;
    end
    "sweep_all": begin
      sweep_all = new(env);
      return sweep_all;
    end
    default: return null;
  endcase
endfunction
