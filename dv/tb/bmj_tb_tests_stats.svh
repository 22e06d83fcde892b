// ============================================================================
// bmj_tb_tests_stats.svh
// Predicted statistics counters and interrupt sources
// ============================================================================

class bmj_tb_test_stats extends bmj_tb_test;
  // Counter snapshots in register order
  localparam int COUNTERS = 7;
  localparam bit [7:0] COUNTER_OFFSETS[COUNTERS] = '{
      CH_BANK_SWAPS,
      CH_FFT_OVF,
      CH_IFFT_OVF,
      CH_FARROW_CLAMPS,
      CH_WORDS_INVALID,
      CH_CYCLE_SLIPS,
      CH_FEC_SATS
  };
  localparam int SWAPS = 0;
  localparam int FFT_OVF = 1;
  localparam int IFFT_OVF = 2;
  localparam int CLAMPS = 3;
  localparam int INVALID = 4;
  localparam int SLIPS = 5;
  localparam int SATS = 6;
  localparam int NOT_PREDICTED = -1;

  // Interrupt events of a channel
  localparam int EVENT_SWAP = 0;
  localparam int EVENT_FFT = 1;
  localparam int EVENT_IFFT = 2;
  localparam int EVENT_CLAMP = 3;
  localparam int EVENT_SAT = 5;
  localparam int EVENT_INVALID = 6;

  // Loops off, timing detector open, Farrow forced
  localparam bit [31:0] TED_OPEN = 32'h000A_4410;
  localparam bit [31:0] FORCE_ZERO = 32'h0001_0000;
  localparam bit [31:0] FORCE_CLAMP = 32'h0001_0600;

  int        channel;
  int        checks;
  bit [31:0] counts  [COUNTERS];

  function new(bmj_tb_env env);
    super.new(env);
  endfunction

  task snapshot_at(int c, longint at, bit [31:0] bits);
    bit [31:0] rdata;
    bit        error;
    env.apb.access_at(at, 1, ch_addr(c, CH_CMD), bits, EXP_OK, rdata, error);
  endtask

  task read_counters(int c);
    for (int k = 0; k < COUNTERS; k++) env.apb.read(ch_addr(c, COUNTER_OFFSETS[k]), counts[k]);
  endtask

  function void expect_counts(string step, int expected[COUNTERS]);
    for (int k = 0; k < COUNTERS; k++) begin
      if (expected[k] == NOT_PREDICTED) continue;
      checks++;
      if (counts[k] != 32'(expected[k]))
        tb_error($sformatf(
                 "%s: counter at 0x%02h reads %0d, expected %0d",
                 step,
                 COUNTER_OFFSETS[k],
                 counts[k],
                 expected[k]
                 ));
    end
    tb_info($sformatf(
            "%s: swaps %0d, FFT %0d, IFFT %0d, clamps %0d, invalid %0d, slips %0d, saturations %0d",
            step,
            counts[SWAPS],
            counts[FFT_OVF],
            counts[IFFT_OVF],
            counts[CLAMPS],
            counts[INVALID],
            counts[SLIPS],
            counts[SATS]
            ));
  endfunction

  function bit [31:0] event_bit(int c, int e);
    return 32'(1) << (8 * c + e);
  endfunction

  task expect_irq_bit(string step, int c, int e, bit expected);
    bit [31:0] value;
    env.apb.read(REG_IRQ_STATUS, value);
    checks++;
    if ((value & event_bit(c, e)) != (expected ? event_bit(c, e) : 0))
      tb_error($sformatf(
               "%s: IRQ_STATUS 0x%08h, event %0d of channel %0d expected %0d",
               step,
               value,
               e,
               c,
               expected
               ));
  endtask

  // New channel settings through COMMIT, then steady traffic past the latency
  task settle(bit [31:0] fft_scale, bit [31:0] farrow, bit [31:0] fec_scale);
    env.apb.write(ch_addr(channel, CH_FFT_SCALE), fft_scale);
    env.apb.write(ch_addr(channel, CH_FARROW_CTRL), farrow);
    env.apb.write(ch_addr(channel, CH_FEC_SCALE), fec_scale);
    command(channel, CMD_COMMIT);
    env.clocks(cfg.latency + 4 * cfg.block_clocks + 20);
  endtask

  // Steady events in every block: windows with and without CLEAR, CLEAR
  // alone, and every SNAPSHOT in a clock that has an event
  task steady_windows(string step, int counter, int window);
    longint a;
    int     expected[COUNTERS];
    int     per_block;
    per_block = window / cfg.block_clocks;
    foreach (expected[k]) expected[k] = NOT_PREDICTED;
    expected[SWAPS]   = 0;
    expected[INVALID] = 0;
    foreach (expected[k]) if (k inside {FFT_OVF, IFFT_OVF, CLAMPS} && k != counter) expected[k] = 0;
    if (counter == FFT_OVF) expected[IFFT_OVF] = NOT_PREDICTED;
    if (counter == CLAMPS) expected[IFFT_OVF] = NOT_PREDICTED;

    a = edge_now() + 8;
    snapshot_at(channel, a, CMD_SNAPSHOT | CMD_CLEAR);
    snapshot_at(channel, a + window, CMD_SNAPSHOT);
    read_counters(channel);
    expected[counter] = per_block;
    expect_counts({step, ", one window"}, expected);

    snapshot_at(channel, a + 2 * window, CMD_SNAPSHOT);
    read_counters(channel);
    expected[counter] = 2 * per_block;
    expect_counts({step, ", two windows without CLEAR"}, expected);

    snapshot_at(channel, a + 3 * window, CMD_CLEAR);
    read_counters(channel);
    expect_counts({step, ", CLEAR alone keeps the snapshot"}, expected);
    snapshot_at(channel, a + 4 * window, CMD_SNAPSHOT | CMD_CLEAR);
    read_counters(channel);
    expected[counter] = per_block;
    expect_counts({step, ", window after CLEAR alone"}, expected);
  endtask

  // An event in the clock of its own write-one-to-clear is kept. The clock
  // of the event is taken from the rise of irq, one clock after the bit sets.
  task clear_meets_event(int c);
    longint gap;
    longint event_edge;
    int     delay;
    bit [31:0] rdata;
    bit        error;

    env.apb.write(REG_IRQ_ENABLE, event_bit(c, EVENT_INVALID));
    env.apb.write(REG_IRQ_STATUS, event_bit(c, EVENT_INVALID));
    env.clocks(2);
    if (env.irq_level) tb_error("irq high with no invalid word");
    env.irq_rises.delete();
    gap = edge_now() + 10;
    env.adc[c].drop_at[gap] = 1;
    env.clocks(cfg.latency + 20);
    if (env.irq_rises.size() != 1) begin
      tb_error($sformatf("%0d rises of irq for one invalid word", env.irq_rises.size()));
      return;
    end
    event_edge = env.irq_rises[0] - 1;
    delay = int'(event_edge - gap);
    tb_info($sformatf("invalid word at the port at %0d sets its bit at edge %0d", gap, event_edge));
    expect_irq_bit("one invalid word", c, EVENT_INVALID, 1);
    env.apb.write(REG_IRQ_STATUS, event_bit(c, EVENT_INVALID));
    expect_irq_bit("cleared", c, EVENT_INVALID, 0);

    // Clear in the clock of the event: the bit stays set
    gap = edge_now() + 10;
    env.adc[c].drop_at[gap] = 1;
    env.apb.access_at(gap + delay, 1, REG_IRQ_STATUS, event_bit(c, EVENT_INVALID), EXP_OK, rdata,
                      error);
    env.clocks(2);
    expect_irq_bit("clear in the clock of the event", c, EVENT_INVALID, 1);
    env.coverage.irq_cg.sample(8);
    if (!env.irq_level) tb_error("irq low after a clear met its event");
    env.apb.write(REG_IRQ_STATUS, event_bit(c, EVENT_INVALID));
    expect_irq_bit("cleared again", c, EVENT_INVALID, 0);

    // Clear one clock later: the bit is cleared
    gap = edge_now() + 10;
    env.adc[c].drop_at[gap] = 1;
    env.apb.access_at(gap + delay + 1, 1, REG_IRQ_STATUS, event_bit(c, EVENT_INVALID), EXP_OK,
                      rdata, error);
    env.clocks(2);
    expect_irq_bit("clear one clock after the event", c, EVENT_INVALID, 0);
    if (env.irq_level) tb_error("irq high after the event was cleared");
    env.apb.write(REG_IRQ_ENABLE, 0);
  endtask

  // Status bit set by its event, irq following the enable, cleared by a one
  task source_check(string step, int c, int e, bit recurring);
    bit [31:0] value;
    checks++;
    expect_irq_bit({step, ", event seen"}, c, e, 1);
    env.apb.write(REG_IRQ_ENABLE, ~event_bit(c, e) & env.regs.irq_mask());
    env.apb.write(REG_IRQ_STATUS, ~event_bit(c, e));
    env.apb.read(REG_IRQ_STATUS, value);
    env.apb.write(REG_IRQ_ENABLE, event_bit(c, e));
    env.apb.read(REG_IRQ_STATUS, value);
    if (!env.irq_level) tb_error($sformatf("%s: irq low with the event enabled", step));
    env.apb.write(REG_IRQ_STATUS, event_bit(c, e));

    // A recurring event comes once a block, which is four clocks in the
    // large build, so the read waits for the next block
    if (recurring) env.clocks(cfg.block_clocks);
    expect_irq_bit({step, ", after write of one"}, c, e, recurring);
    env.apb.write(REG_IRQ_ENABLE, 0);
    env.apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  task body();
    int        window;
    int        expected[COUNTERS];
    longint    a;
    bit [31:0] value;

    channel = 0;
    checks  = 0;
    window  = 32 * cfg.block_clocks;

    // Channels past the second carry random traffic throughout
    for (int c = 2; c < cfg.num_channels; c++) env.adc[c].start_random(0.2, 60);

    // Loops off, so code c leaves the ADC interface as 16 c
    env.apb.write(ch_addr(channel, CH_ADC_LOOP), 0);
    env.apb.write(ch_addr(channel, CH_TED_CTRL), TED_OPEN);
    env.apb.write(ch_addr(channel, CH_DISP), 0);
    command(channel, CMD_APPLY);
    wait_bank(channel, 0);

    // Forward saturation: a DC input of 1600 per component sums to 256 or
    // 1024 times that in bin 0 without shifts
    env.adc[channel].start_constant(SRC_DC, 100);
    settle(0, FORCE_ZERO, ch_reset_value(CH_FEC_SCALE, cfg.fft_points));
    env.apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    steady_windows("forward saturation", FFT_OVF, window);
    source_check("forward saturation", channel, EVENT_FFT, 1);

    // An idle channel out of reset counts every clock as an invalid word
    if (cfg.num_channels > 1) begin
      a = edge_now() + 8;
      snapshot_at(1, a, CMD_SNAPSHOT | CMD_CLEAR);
      snapshot_at(1, a + 2 * window, CMD_SNAPSHOT);
      env.apb.read(ch_addr(1, CH_WORDS_INVALID), value);
      checks++;
      if (value != 32'(2 * window))
        tb_error($sformatf("idle channel 1: WORDS_INVALID %0d over %0d clocks", value, 2 * window));
      env.adc[1].start_random(0.2, 60);
    end

    // Inverse saturation: an impulse in sample 0 of every word stays below
    // full scale in every forward stage (at most 8 impulses of 2874 in a
    // block) and leaves the inverse at N times its size without shifts
    env.adc[channel].start_constant(SRC_IMPULSE, 127);
    settle(0, FORCE_ZERO, ch_reset_value(CH_FEC_SCALE, cfg.fft_points));
    env.apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    steady_windows("inverse saturation", IFFT_OVF, window);
    expect_irq_bit("inverse saturation, no forward event", channel, EVENT_FFT, 0);
    source_check("inverse saturation", channel, EVENT_IFFT, 1);

    // Farrow clamp: a forced delay of 0.75 sample clamps every block. The
    // random codes of at most 30 cannot saturate the forward transform with
    // its reset schedule.
    env.adc[channel].start_random(0.0, 30);
    settle(ch_reset_value(CH_FFT_SCALE, cfg.fft_points), FORCE_CLAMP,
           ch_reset_value(CH_FEC_SCALE, cfg.fft_points));
    env.apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    steady_windows("Farrow clamp", CLAMPS, window);
    source_check("Farrow clamp", channel, EVENT_CLAMP, 1);

    // Invalid words in the middle of a window, far from both snapshots
    settle(ch_reset_value(CH_FFT_SCALE, cfg.fft_points), FORCE_ZERO, 0);
    env.apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    foreach (expected[k]) expected[k] = 0;
    expected[IFFT_OVF] = NOT_PREDICTED;
    expected[SLIPS]    = NOT_PREDICTED;
    a = edge_now() + 8;
    for (int k = 0; k < 5; k++) env.adc[channel].drop_at[a+20+7*k] = 1;
    snapshot_at(channel, a, CMD_SNAPSHOT | CMD_CLEAR);
    snapshot_at(channel, a + 2 * cfg.latency + 100, CMD_SNAPSHOT | CMD_CLEAR);
    read_counters(channel);
    expected[INVALID] = 5;
    expect_counts("five invalid words, soft-symbol scale zero", expected);
    source_check("invalid words", channel, EVENT_INVALID, 0);
    expect_irq_bit("soft-symbol scale zero", channel, EVENT_SAT, 0);
    clear_meets_event(channel);

    // Bank swaps, one per APPLY that is waited for
    env.apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    snapshot_at(channel, edge_now() + 8, CMD_SNAPSHOT | CMD_CLEAR);
    expect_irq_bit("no APPLY", channel, EVENT_SWAP, 0);
    for (int k = 1; k <= 3; k++) begin
      env.apb.write(ch_addr(channel, CH_DISP), 32'(k * 1000));
      command(channel, CMD_APPLY);
      wait_bank(channel, k * 1000);
    end
    snapshot_at(channel, edge_now() + 8, CMD_SNAPSHOT);
    read_counters(channel);
    foreach (expected[k]) expected[k] = NOT_PREDICTED;
    expected[SWAPS]   = 3;
    expected[FFT_OVF] = 0;
    expected[INVALID] = 0;
    expected[CLAMPS]  = 0;
    expect_counts("three APPLYs", expected);
    source_check("bank swap", channel, EVENT_SWAP, 0);

    // Soft-symbol saturation at the largest scale with a loud input
    env.adc[channel].start_constant(SRC_DC, 100);
    settle(ch_reset_value(CH_FFT_SCALE, cfg.fft_points), FORCE_ZERO, 32'hFFFF);
    env.apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    a = edge_now() + 8;
    snapshot_at(channel, a, CMD_SNAPSHOT | CMD_CLEAR);
    snapshot_at(channel, a + window, CMD_SNAPSHOT);
    read_counters(channel);
    checks++;
    if (counts[SATS] == 0) tb_error("no soft-symbol saturation at the largest scale");
    expected[SWAPS]   = 0;
    if (cfg.fft_points == LARGE_FFT_POINTS) expected[FFT_OVF] = NOT_PREDICTED;
    expect_counts("soft-symbol scale 0xFFFF", expected);
    source_check("soft-symbol saturation", channel, EVENT_SAT, 1);

    // A channel reset clears the counters and their snapshots
    env.port_vif.cb.ch_rst_n[channel] <= 1'b0;
    env.clocks(10);
    env.port_vif.cb.ch_rst_n[channel] <= 1'b1;
    env.wait_out_of_reset(channel);
    read_counters(channel);
    foreach (expected[k]) expected[k] = 0;
    expect_counts("after a channel reset", expected);
    env.adc[channel].start_random(0.2, 60);
    env.clocks(3 * cfg.latency);
    tb_info($sformatf("%0d counter and interrupt checks, %0d irq reads checked", checks,
                      env.irq_reads_checked));
  endtask

  task finish();
    measure_latency();
  endtask
endclass

// ----------------------------------------------------------------------------
// Cycle slips and soft-symbol saturations to the count, and interrupt
// event 4, on carrier steps of the pattern
// ----------------------------------------------------------------------------
class bmj_tb_test_slips extends bmj_tb_test;
  localparam int EVENT_SLIP = 4;
  localparam int EVENT_SAT = 5;
  localparam int EVENT_INVALID = 6;

  // A QPSK component at the symbol scale, and the spread that the
  // transforms and the rounded carrier steps leave around it
  localparam int QPSK_LEVEL = 2896;
  localparam int LEVEL_SPREAD = 64;
  localparam int COMPONENTS = 4 * SYMS;

  // Valid words of zero codes before the stream, and their slips: every test
  // phase ties on a zero symbol, the smallest one wins, and the jump of 16
  // test phases from the reset estimate is a slip in each polarization
  localparam int ZERO_WORDS = 8;
  localparam int ZERO_RUN_SLIPS = 2;

  // Words of the slip_pattern case at which the interrupt is exercised: a
  // write of one in the clock of the event, and one clock after it
  localparam int CLEAR_AT_EVENT_WORD = 300;
  localparam int CLEAR_AFTER_EVENT_WORD = 500;

  typedef enum int {
    ACT_SNAPSHOT,
    ACT_READ_SLIPS,
    ACT_READ_SATS,
    ACT_IRQ_CHECK,
    ACT_IRQ_CLEAR,
    ACT_IRQ_CLEAR_ALL,
    ACT_IRQ_ENABLE
  } action_e;

  typedef struct {
    longint  at;
    action_e kind;
    bit      clear;
    int      window;
    bit      expected;
  } action_t;

  bmj_tb_scenario scenario;
  longint         stream_start;
  action_t        actions       [$];
  int             checks;
  int             sats_per_word;

  function new(bmj_tb_env env);
    super.new(env);
  endfunction

  // The phase search returns every symbol of the pattern to a QPSK point,
  // so every component of a valid word saturates or none does
  function bit predict_saturations();
    int scale;
    int low;
    int high;
    scale = scenario.get("reg_FEC_SCALE") & 32'hFFFF;
    low   = ((QPSK_LEVEL - LEVEL_SPREAD) * scale) >>> 12;
    high  = ((QPSK_LEVEL + LEVEL_SPREAD) * scale) >>> 12;
    if (low >= 129) sats_per_word = COMPONENTS;
    else if (high < 127) sats_per_word = 0;
    else begin
      tb_error($sformatf("soft-symbol scale %0d puts the QPSK level too close to full scale", scale
               ));
      return 0;
    end
    tb_info($sformatf(
            "soft-symbol scale %0d: %0d saturated components per word", scale, sats_per_word));
    return 1;
  endfunction

  // Edge that samples output word w at the soft-symbol ports
  function longint word_edge(int w);
    return stream_start + longint'(w) + longint'(cfg.latency);
  endfunction

  function bit [31:0] slip_bit();
    return 32'(1) << EVENT_SLIP;
  endfunction

  function void add(longint at, action_e kind, bit clear = 0, int window = -1, bit expected = 0);
    action_t item;
    item.at       = at;
    item.kind     = kind;
    item.clear    = clear;
    item.window   = window;
    item.expected = expected;
    actions.push_back(item);
  endfunction

  // Windows that start on the same word share one count. A window starting
  // on the word after the previous one ends clears the count with the
  // previous window's closing SNAPSHOT.
  function bit add_windows();
    int count;
    count = scenario.score_first.size();
    for (int k = 0; k < count; k++) begin
      bit shares_start;
      bit clears;
      shares_start = k > 0 && scenario.score_first[k] == scenario.score_first[k-1];
      if (k > 0 && !shares_start && scenario.score_first[k] != scenario.score_last[k-1] + 1) begin
        tb_error($sformatf(
                 "window %0d neither shares the start of window %0d nor follows it", k, k - 1));
        return 0;
      end
      if (k == 0) add(word_edge(scenario.score_first[0]), ACT_SNAPSHOT, 1);
      clears = k + 1 < count && scenario.score_first[k+1] == scenario.score_last[k] + 1;
      add(word_edge(scenario.score_last[k] + 1), ACT_SNAPSHOT, clears);
      add(word_edge(scenario.score_last[k] + 1) + 3, ACT_READ_SLIPS, 0, k);
      add(word_edge(scenario.score_last[k] + 1) + 6, ACT_READ_SATS, 0, k);
    end
    return 1;
  endfunction

  // Status bit of event 4 around each step, with the enable on, off and on
  function void add_irq_schedule();
    add(word_edge(100), ACT_IRQ_CLEAR_ALL);
    add(word_edge(150), ACT_IRQ_CHECK, 0, -1, 0);
    add(word_edge(210), ACT_IRQ_CHECK, 0, -1, 1);
    add(word_edge(214), ACT_IRQ_CLEAR);
    add(word_edge(220), ACT_IRQ_CHECK, 0, -1, 0);
    add(word_edge(CLEAR_AT_EVENT_WORD), ACT_IRQ_CLEAR);
    add(word_edge(CLEAR_AT_EVENT_WORD + 6), ACT_IRQ_CHECK, 0, -1, 1);
    add(word_edge(CLEAR_AT_EVENT_WORD + 12), ACT_IRQ_CLEAR);
    add(word_edge(CLEAR_AT_EVENT_WORD + 18), ACT_IRQ_CHECK, 0, -1, 0);
    add(word_edge(380), ACT_IRQ_ENABLE, 0, -1, 0);
    add(word_edge(410), ACT_IRQ_CHECK, 0, -1, 1);
    add(word_edge(416), ACT_IRQ_ENABLE, 0, -1, 1);
    add(word_edge(422), ACT_IRQ_CHECK, 0, -1, 1);
    add(word_edge(428), ACT_IRQ_CLEAR);
    add(word_edge(434), ACT_IRQ_CHECK, 0, -1, 0);
    add(word_edge(CLEAR_AFTER_EVENT_WORD) + 1, ACT_IRQ_CLEAR);
    add(word_edge(CLEAR_AFTER_EVENT_WORD + 6), ACT_IRQ_CHECK, 0, -1, 0);
    add(word_edge(610), ACT_IRQ_CHECK, 0, -1, 0);
    add(word_edge(710), ACT_IRQ_CHECK, 0, -1, 1);
    add(word_edge(716), ACT_IRQ_CLEAR);
    add(word_edge(722), ACT_IRQ_CHECK, 0, -1, 0);
    add(word_edge(999), ACT_IRQ_CHECK, 0, -1, 0);
  endfunction

  task run_action(action_t item);
    bit [31:0] rdata;
    bit        error;
    case (item.kind)
      ACT_SNAPSHOT:
      env.apb.access_at(item.at, 1, ch_addr(0, CH_CMD),
                        item.clear ? (CMD_SNAPSHOT | CMD_CLEAR) : CMD_SNAPSHOT, EXP_OK, rdata,
                        error);
      ACT_READ_SLIPS: begin
        int expected;
        env.apb.access_at(item.at, 0, ch_addr(0, CH_CYCLE_SLIPS), 0, EXP_OK, rdata, error);
        expected = scenario.get($sformatf("expect_slips_%0d", item.window));
        checks++;
        tb_info($sformatf(
                "window %0d (words %0d to %0d): %0d cycle slips, model %0d",
                item.window,
                scenario.score_first[item.window],
                scenario.score_last[item.window],
                rdata,
                expected
                ));
        if (rdata != 32'(expected))
          tb_error($sformatf(
                   "window %0d (words %0d to %0d): CYCLE_SLIPS %0d, model %0d",
                   item.window,
                   scenario.score_first[item.window],
                   scenario.score_last[item.window],
                   rdata,
                   expected
                   ));
      end
      ACT_READ_SATS: begin
        int words;
        words = scenario.score_last[item.window] - scenario.score_first[item.window] + 1;
        env.apb.access_at(item.at, 0, ch_addr(0, CH_FEC_SATS), 0, EXP_OK, rdata, error);
        checks++;
        if (rdata != 32'(sats_per_word * words))
          tb_error($sformatf(
                   "window %0d (words %0d to %0d): FEC_SATS %0d, expected %0d",
                   item.window,
                   scenario.score_first[item.window],
                   scenario.score_last[item.window],
                   rdata,
                   sats_per_word * words
                   ));
      end
      ACT_IRQ_CHECK: begin
        bit [31:0] quiet;
        env.apb.access_at(item.at, 0, REG_IRQ_STATUS, 0, EXP_OK, rdata, error);
        checks++;

        // Invalid words after the stream may set event 6
        quiet = ~(slip_bit() | (32'(1) << EVENT_SAT) | (32'(1) << EVENT_INVALID));
        if ((rdata & quiet) != 0)
          tb_error(
              $sformatf(
              "IRQ_STATUS 0x%08h at edge %0d: an event other than 4, 5 or 6 is set", rdata, item.at
              ));
        if (rdata[EVENT_SAT] != (sats_per_word > 0))
          tb_error($sformatf(
                   "IRQ_STATUS 0x%08h at edge %0d: event 5 reads %0d, expected %0d",
                   rdata,
                   item.at,
                   rdata[EVENT_SAT],
                   sats_per_word > 0
                   ));
        if (rdata[EVENT_SLIP] != item.expected)
          tb_error($sformatf(
                   "IRQ_STATUS 0x%08h at edge %0d: event 4 of channel 0 reads %0d, expected %0d",
                   rdata,
                   item.at,
                   rdata[EVENT_SLIP],
                   item.expected
                   ));
      end
      ACT_IRQ_CLEAR:
      env.apb.access_at(item.at, 1, REG_IRQ_STATUS, slip_bit(), EXP_OK, rdata, error);
      ACT_IRQ_CLEAR_ALL:
      env.apb.access_at(item.at, 1, REG_IRQ_STATUS, 32'hFFFF_FFFF, EXP_OK, rdata, error);
      default:
      env.apb.access_at(item.at, 1, REG_IRQ_ENABLE, item.expected ? slip_bit() : 0, EXP_OK, rdata,
                        error);
    endcase
  endtask

  task zero_prelude();
    bit [31:0] value;
    command(0, CMD_SNAPSHOT | CMD_CLEAR);
    env.adc[0].start_constant(SRC_DC, 0);
    env.clocks(ZERO_WORDS);
    env.adc[0].source = SRC_IDLE;
    env.clocks(cfg.latency + 20);
    command(0, CMD_SNAPSHOT);

    env.apb.read(ch_addr(0, CH_CYCLE_SLIPS), value);
    checks++;
    tb_info($sformatf("zero words: %0d cycle slips, expected %0d", value, ZERO_RUN_SLIPS));
    if (value != ZERO_RUN_SLIPS)
      tb_error($sformatf("zero words: CYCLE_SLIPS %0d, expected %0d", value, ZERO_RUN_SLIPS));
    env.apb.read(ch_addr(0, CH_FEC_SATS), value);
    checks++;
    if (value != 0) tb_error($sformatf("zero words: FEC_SATS %0d, expected 0", value));
    env.apb.read(REG_IRQ_STATUS, value);
    checks++;
    if (value[EVENT_SLIP] != (ZERO_RUN_SLIPS > 0))
      tb_error($sformatf(
               "zero words: IRQ_STATUS 0x%08h, event 4 expected %0d", value, ZERO_RUN_SLIPS > 0));

    // The stream starts from the reset estimate again
    env.port_vif.cb.ch_rst_n[0] <= 1'b0;
    env.clocks(10);
    env.port_vif.cb.ch_rst_n[0] <= 1'b1;
    env.wait_out_of_reset(0);
    wait_bank(0, clamp_disp(int'($signed(18'(scenario.get("reg_DISP"))))));
  endtask

  task body();
    int words;
    scenario = new();
    if (cfg.scenario == "" || !scenario.load(cfg.scenario, cfg.fft_points)) begin
      tb_error("scenario could not be loaded");
      return;
    end
    if (scenario.get("pattern") != 1) begin
      tb_error("the slip test needs a pattern scenario");
      return;
    end
    words  = scenario.get("clocks");
    checks = 0;
    if (!predict_saturations()) return;

    // Channel 0 alone leaves reset, so no other channel sets a status bit
    env.port_vif.cb.ch_rst_n <= '0;
    env.clocks(4);
    env.port_vif.cb.ch_rst_n <= 1;
    env.wait_out_of_reset(0);
    foreach (scenario.reg_keys[i]) begin
      env.apb.write(ch_addr(0, bmj_tb_scenario::reg_offset(scenario.reg_keys[i])),
                    32'(scenario.values[scenario.reg_keys[i]]));
    end
    command(0, CMD_COMMIT | CMD_APPLY);
    wait_bank(0, clamp_disp(int'($signed(18'(scenario.get("reg_DISP"))))));
    zero_prelude();

    // Word 0 on the first word of a block
    stream_start = edge_now() + 12;
    while ((stream_start - env.resets.release_sample[0]) % cfg.block_clocks != 0) stream_start++;
    env.adc[0].start_sample = stream_start;
    env.adc[0].start_scenario(scenario);
    env.scoreboard[0].scenario   = scenario;
    env.scoreboard[0].pattern_on = 1;
    tb_info($sformatf("channel 0: word 0 at edge %0d", stream_start));

    // Event 4 alone drives irq. The status bits of the invalid words before
    // the stream are cleared once the stream runs.
    env.apb.write(REG_IRQ_ENABLE, slip_bit());

    actions.delete();
    if (!add_windows()) return;
    add_irq_schedule();
    actions.sort() with (item.at);
    for (int i = 1; i < actions.size(); i++) begin
      if (actions[i].at < actions[i-1].at + 3)
        tb_error(
            $sformatf(
            "actions at edges %0d and %0d leave no room for the bus", actions[i-1].at, actions[i].at
            ));
    end
    foreach (actions[i]) run_action(actions[i]);
    while (!env.adc[0].scenario_done()) env.clocks(16);
    tb_info($sformatf(
            "%0d counter and status checks, %0d irq reads checked", checks, env.irq_reads_checked));
  endtask
endclass
