// ============================================================================
// bmj_tb_env.svh
// Agents, models and checks wired to the top's ports
// ============================================================================

// A committed set as the sideband shows it
typedef struct {
  longint               edge_done;
  logic [LOG2N_MAX-1:0] fft_shift;
  logic [LOG2N_MAX-1:0] ifft_shift;
  bit                   modulation;
  dbp_cfg_t             dbp;
} commit_t;

// A read of PILOT_STATUS and the edge at which it completed
typedef struct {
  longint    at;
  bit [31:0] value;
} pilot_read_t;

class bmj_tb_env;
  localparam int PILOT_REGS = 1 + $size(CH_PILOT_SEQ_OFFSETS);
  typedef bit [31:0] pilot_regs_t[PILOT_REGS];

  bmj_tb_cfg             cfg;
  virtual bmj_tb_port_if port_vif;
  virtual bmj_tb_apb_if  apb_vif;
  bmj_tb_apb_agent       apb;
  bmj_tb_reset_model     resets;
  bmj_tb_reg_model       regs;
  bmj_tb_coverage        coverage;
  bmj_tb_adc_model       adc                 [NUM_CHANNELS_MAX];
  bmj_tb_scoreboard      scoreboard          [NUM_CHANNELS_MAX];

  // Committed sets per channel in order, and checks of the sideband
  commit_t               commits             [NUM_CHANNELS_MAX]          [$];
  int                    commit_checked_words[NUM_CHANNELS_MAX];
  bit                    commit_check_on;
  side_t                 last_adcif_side     [NUM_CHANNELS_MAX];
  int                    probe_valid_errors  [NUM_CHANNELS_MAX];
  int                    probe_valid_checked [NUM_CHANNELS_MAX];
  int                    farrow_offset;
  int                    dbp_offset;
  int                    dbp_cfg_errors      [NUM_CHANNELS_MAX];
  int                    dbp_cfg_checked     [NUM_CHANNELS_MAX];
  dbp_cfg_t              last_dbp_cfg        [NUM_CHANNELS_MAX];
  bit                    last_dbp_valid      [NUM_CHANNELS_MAX];
  int                    modulation_expect   [NUM_CHANNELS_MAX][longint];
  int                    modulation_checked;
  pilot_read_t           pilot_status        [NUM_CHANNELS_MAX]          [$];

  // Pilot mode as the ports show it: the lock of each polarization in the
  // last valid word, a SEARCH read since the last restart or lock, the
  // committed pilot registers and PILOT_STATUS reads against the marks
  bit                    pilot_locked        [NUM_CHANNELS_MAX]          [2];
  bit                    pilot_search_read   [NUM_CHANNELS_MAX]          [2];
  bit                    was_in_reset        [NUM_CHANNELS_MAX];
  pilot_regs_t           pilot_committed_regs[NUM_CHANNELS_MAX];
  int                    pilot_status_marked;
  int                    pilot_status_errors;

  longint                sample;
  bit                    running;
  bit                    global_reset_noted;

  // Edges of the interrupt line
  bit                    irq_level;
  longint                irq_rises           [               $];
  longint                irq_falls           [               $];
  int                    irq_reads_checked;
  int                    apb_waits;

  function new(bmj_tb_cfg cfg, virtual bmj_tb_port_if port_vif, virtual bmj_tb_apb_if apb_vif);
    this.cfg      = cfg;
    this.port_vif = port_vif;
    this.apb_vif  = apb_vif;
    apb           = new(apb_vif, cfg);
    resets        = new(cfg.num_channels);
    regs          = new(cfg);
    coverage      = new();
    // A random initial state would leave the previous word's settings
    // undefined, so the first checked word is compared with nothing
    for (int c = 0; c < NUM_CHANNELS_MAX; c++) begin
      adc[c]             = new(c, cfg);
      scoreboard[c]      = new(c, cfg);
      last_adcif_side[c] = '0;
    end
    farrow_offset = cfg.latency - LAT_MIMO - LAT_FOE - LAT_PILOT - LAT_BPS - LAT_FEC;
    dbp_offset    = farrow_offset - LAT_FARROW - DBP_LATENCY;
    bmj_tb_probe_hub::start(cfg.fft_points);
    for (int c = 0; c < NUM_CHANNELS_MAX; c++) bmj_tb_probe_hub::dbp[c].coverage = coverage;
    reset_commits();
    reset_pilot();
  endfunction

  // Pilot registers of a channel, PILOT_CTRL first
  function bit [7:0] pilot_offset(int r);
    return r == 0 ? CH_PILOT_CTRL : CH_PILOT_SEQ_OFFSETS[r-1];
  endfunction

  function void reset_pilot();
    for (int c = 0; c < NUM_CHANNELS_MAX; c++) begin
      pilot_locked[c]      = '{0, 0};
      pilot_search_read[c] = '{0, 0};
      was_in_reset[c]      = 1;
      for (int r = 0; r < PILOT_REGS; r++)
      pilot_committed_regs[c][r] = ch_reset_value(pilot_offset(r), cfg.fft_points);
    end
  endfunction

  // A global reset adds the reset set as a commit rather than replacing the
  // list, so that words entered before it and still in flight are checked
  // against the sets that they carry
  function void reset_commits(longint at = -1);
    for (int c = 0; c < NUM_CHANNELS_MAX; c++) begin
      commit_t initial_set;
      bit [31:0] scale;
      scale                   = ch_reset_value(CH_FFT_SCALE, cfg.fft_points);
      initial_set.edge_done   = at < 0 ? -1 : at - 2;
      initial_set.fft_shift   = scale[9:0];
      initial_set.ifft_shift  = scale[25:16];
      initial_set.modulation  = 0;
      initial_set.dbp         = '0;
      initial_set.dbp.taps[0] = DBP_TAP_ONE;
      if (at < 0) commits[c].delete();
      commits[c].push_back(initial_set);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Clock loop: sample, model, check, then drive the next clock
  // --------------------------------------------------------------------------
  task run();
    running = 1;
    forever begin
      @(port_vif.cb);
      tick();
    end
  endtask

  function void tick();
    bit [NUM_CHANNELS_MAX-1:0] ctrl_write;
    bit [NUM_CHANNELS_MAX-1:0] ctrl_value;
    bit                        apb_done;
    bit                        write;
    bit [                11:0] address;
    bit [                31:0] wdata;
    bit [                 3:0] strobe;
    int                        page;

    sample     = edge_now();
    ctrl_write = 0;
    ctrl_value = 0;
    apb_done   = apb_vif.cb.psel_mon && apb_vif.cb.penable_mon && apb_vif.cb.pready;
    write      = apb_vif.cb.pwrite_mon;
    address    = apb_vif.cb.paddr_mon;
    wdata      = apb_vif.cb.pwdata_mon;
    strobe     = apb_vif.cb.pstrb_mon;
    page       = regs.page_of(address);
    if (apb_done && write && page >= 0 && address[7:0] == CH_CTRL && strobe[0] && !apb_vif.cb.pslverr) begin
      ctrl_write[page] = 1;
      ctrl_value[page] = wdata[0];
    end

    // Reset state of this sample
    resets.step(sample, port_vif.cb.rst_n_mon, port_vif.cb.ch_rst_n_mon, ctrl_write, ctrl_value);
    if (!port_vif.cb.rst_n_mon) begin
      regs.reset();
      reset_pilot();
      if (!global_reset_noted) reset_commits(sample);
      global_reset_noted = 1;
    end else begin
      global_reset_noted = 0;
    end

    // Channel resets during a scan or under a lock
    for (int c = 0; c < cfg.num_channels; c++) begin
      if (resets.in_reset[c] && !was_in_reset[c] && !resets.global_in_reset) begin
        int kind;
        kind = 0;
        if (pilot_search_read[c][0] || pilot_search_read[c][1]) kind = 1;
        if (pilot_locked[c][0] || pilot_locked[c][1]) kind = 2;
        coverage.pilot_cg.sample(PILOT_POINT_RESET, 0, kind);
        pilot_locked[c]      = '{0, 0};
        pilot_search_read[c] = '{0, 0};
      end
      was_in_reset[c] = resets.in_reset[c] || resets.global_in_reset;
    end

    // Register transfers
    if (apb_done && !resets.global_in_reset) observe_apb(write, address, wdata, strobe);
    if (apb_done || resets.global_in_reset) apb_waits = 0;
    else if (apb_vif.cb.psel_mon && apb_vif.cb.penable_mon) apb_waits++;

    // Interrupt line
    if (port_vif.cb.irq === 1'b1 && !irq_level) begin
      irq_rises.push_back(sample);
      irq_level = 1;
    end else if (port_vif.cb.irq === 1'b0 && irq_level) begin
      irq_falls.push_back(sample);
      irq_level = 0;
    end

    // Datapath
    for (int c = 0; c < cfg.num_channels; c++) begin
      bit [3:0] valid;
      bit       accepted;
      valid    = port_vif.cb.adc_valid_mon[c];
      accepted = (&valid) && !resets.in_reset[c];
      coverage.word_cg.sample(valid, resets.in_reset[c]);
      scoreboard[c].step(sample, accepted, resets.in_reset[c], port_vif.cb.fec_frame_valid[c],
                         port_vif.cb.fec_x[c], port_vif.cb.fec_y[c], adc[c].presented_word);
      scoreboard[c].pilot_allowed = regs.pilot_committed[c];
      scoreboard[c].pilot_marks(sample, resets.in_reset[c], port_vif.cb.fec_frame_valid[c], {
                                port_vif.cb.fec_pilot_y[c], port_vif.cb.fec_pilot_x[c]}, {
                                port_vif.cb.fec_pilot_start_y[c], port_vif.cb.fec_pilot_start_x[c]
                                });
      if (port_vif.cb.fec_frame_valid[c] && !resets.in_reset[c]) begin
        if (!pilot_locked[c][0] && !pilot_locked[c][1] && port_vif.cb.fec_pilot_x[c] != 0 &&
            port_vif.cb.fec_pilot_y[c] != 0)
          coverage.pilot_cg.sample(PILOT_POINT_LOCK, 0, 1);
        pilot_locked[c][0] = port_vif.cb.fec_pilot_x[c] != 0;
        pilot_locked[c][1] = port_vif.cb.fec_pilot_y[c] != 0;
        for (int p = 0; p < 2; p++) if (pilot_locked[c][p]) pilot_search_read[c][p] = 0;
      end
      if (adc[c].presented_word >= 0) adc[c].synth.advance(port_vif.cb.synth_word[c]);
      check_probes(c, sample - 1);
      check_dbp_input(c, sample - 1);
    end

    // Next clock
    for (int c = 0; c < NUM_CHANNELS_MAX; c++) begin
      logic [3:0][127:0][7:0] data;
      logic [3:0]             valid;
      bit                     hold;
      hold = resets.global_in_reset || (sample + 1 <= resets.unknown_until);
      if (c < cfg.num_channels) adc[c].next_word(sample + 1, hold, data, valid);
      else begin
        data  = '0;
        valid = '0;
      end
      port_vif.cb.adc_data[c]  <= data;
      port_vif.cb.adc_valid[c] <= valid;
    end
  endfunction

  function void observe_apb(bit write, bit [11:0] address, bit [31:0] wdata, bit [3:0] strobe);
    string   message;
    int      page;
    region_e region;
    bit      error;
    bit      in_reset;
    error = apb_vif.cb.pslverr;
    message = regs.observe(write, address, wdata, strobe, apb_vif.cb.prdata, error, resets.in_reset,
                           resets.unknown);
    if (message != "") tb_error(message);

    // irq is the OR of both pairs' enabled status flops. A read shows one
    // pair, so irq is decided exactly only while the other has no enabled bit.
    if (!write && !error && (address == REG_IRQ_STATUS || address == REG_IRQ2_STATUS)) begin
      bit        expected_irq;
      bit [31:0] enable;
      bit [31:0] other_enable;
      enable       = address == REG_IRQ_STATUS ? regs.irq_enable : regs.irq2_enable;
      other_enable = address == REG_IRQ_STATUS ? regs.irq2_enable : regs.irq_enable;
      expected_irq = |(apb_vif.cb.prdata & enable);
      irq_reads_checked++;
      if (port_vif.cb.irq !== expected_irq && (other_enable == 0 || expected_irq)) begin
        tb_error($sformatf(
                 "irq %0b with %s 0x%08h, enables 0x%08h and 0x%08h",
                 port_vif.cb.irq,
                 address == REG_IRQ_STATUS ? "IRQ_STATUS" : "IRQ2_STATUS",
                 apb_vif.cb.prdata,
                 regs.irq_enable,
                 regs.irq2_enable
                 ));
      end
    end
    page     = regs.page_of(address);
    in_reset = page >= 0 ? resets.in_reset[page] : 0;
    if (page == -2)
      region = int'(address[11:8]) <= NUM_CHANNELS_MAX ? REGION_ABSENT : REGION_UNMAPPED;
    else if (regs.access_of(address) == ACC_NONE) region = REGION_UNMAPPED;
    else if (page == -1) region = REGION_GLOBAL;
    else if (address[7:0] == CH_CMD) region = REGION_COMMAND;
    else if (ch_access(address[7:0]) inside {ACC_RO, ACC_W1C}) region = REGION_STATUS;
    else region = REGION_CONFIG;
    coverage.apb_cg.sample(region, write, error, apb_waits, in_reset);

    // Counter snapshots, interrupt sources and refused sweep starts
    if (!write && !error && page >= 0) begin
      case (address[7:0])
        CH_BANK_SWAPS, CH_FFT_OVF, CH_IFFT_OVF, CH_FARROW_CLAMPS, CH_WORDS_INVALID, CH_CYCLE_SLIPS,
        CH_FEC_SATS, CH_DBP_SATS:
        coverage.counter_cg.sample(address[7:0], apb_vif.cb.prdata != 0);
        CH_EST_STATUS: if (apb_vif.cb.prdata[1]) coverage.sweep_cg.sample(SWEEP_START_REFUSED);
        CH_PILOT_ERRORS: coverage.pilot_cg.sample(PILOT_POINT_COUNTER, 0, int'(apb_vif.cb.prdata));
        CH_LOCK_LOSSES: coverage.pilot_cg.sample(PILOT_POINT_COUNTER, 1, int'(apb_vif.cb.prdata));
        default: ;
      endcase
    end
    if (!write && !error && address == REG_IRQ_STATUS) begin
      for (int c = 0; c < cfg.num_channels; c++) begin
        for (int e = 0; e < 8; e++) if (apb_vif.cb.prdata[8*c+e]) coverage.irq_cg.sample(e);
      end
    end
    if (!write && !error && address == REG_IRQ2_STATUS) begin
      for (int c = 0; c < cfg.num_channels; c++) begin
        if (apb_vif.cb.prdata[8*c]) coverage.irq_cg.sample(9);
        if (apb_vif.cb.prdata[8*c+PILOT_EVENT_LOCK])
          coverage.pilot_cg.sample(PILOT_POINT_EVENT, PILOT_EVENT_LOCK, 1);
        if (apb_vif.cb.prdata[8*c+PILOT_EVENT_LOSS])
          coverage.pilot_cg.sample(PILOT_POINT_EVENT, PILOT_EVENT_LOSS, 1);
      end
    end
    if (!write && !error && page >= 0 && address[7:0] == CH_PILOT_STATUS) begin
      pilot_status[page].push_back('{sample, apb_vif.cb.prdata});
      observe_pilot_status(page, apb_vif.cb.prdata);
    end

    // Commands
    if (page >= 0 && write && address[7:0] == CH_CMD && strobe[0]) begin
      int phase;
      bit first_after;
      phase = resets.release_sample[page] >= 0 ?
          resets.block_phase(page, sample, cfg.block_clocks) : 0;
      first_after = !in_reset && sample == resets.release_sample[page];
      coverage.command_cg.sample(wdata[5:0], phase, in_reset, first_after);
      if (!in_reset && (wdata[2] || wdata[3])) coverage.stats_cg.sample(wdata[2], wdata[3]);
      if (!error && wdata[1]) begin
        commit_t set;
        bit [31:0] scale;
        scale          = regs.channel_regs[page][CH_FFT_SCALE];
        set.edge_done  = sample;
        set.fft_shift  = scale[9:0];
        set.ifft_shift = scale[25:16];
        set.modulation = regs.channel_regs[page][CH_MODE][0];
        set.dbp        = dbp_shadows(page);
        commits[page].push_back(set);
        if (regs.channel_regs[page][CH_PILOT_CTRL][0]) regs.pilot_committed[page] = 1;
        observe_pilot_commit(page);
      end
    end
  endfunction

  // A read returns the description of the word on the soft-symbol ports in
  // the clock in which it completes, so LOCKED agrees with that word's marks
  function void observe_pilot_status(int c, bit [31:0] value);
    bit [1:0][SYMS-1:0] marks;
    marks = {port_vif.cb.fec_pilot_y[c], port_vif.cb.fec_pilot_x[c]};
    for (int p = 0; p < 2; p++) begin
      int state;
      state = int'(value[16*p+:2]);
      coverage.pilot_cg.sample(PILOT_POINT_STATE, p, state);
      if (value[16*p+3]) coverage.pilot_cg.sample(PILOT_POINT_EXCHANGED, p, 1);
      pilot_search_read[c][p] = state == PILOT_STATE_SEARCH;
      if (port_vif.cb.fec_frame_valid[c]) begin
        pilot_status_marked++;
        if ((state == PILOT_STATE_LOCKED) != (marks[p] != 0)) begin
          pilot_status_errors++;
          tb_error($sformatf(
                   "channel %0d: PILOT_STATUS 0x%08h, %s pilot mask 0x%h on the word at the ports",
                   c,
                   value,
                   p == 0 ? "X" : "Y",
                   marks[p]
                   ));
        end
      end
    end
  endfunction

  // A COMMIT that changes a pilot register restarts both polarizations, and
  // one that changes none leaves a lock as it is
  function void observe_pilot_commit(int c);
    bit changed;
    changed = 0;
    for (int r = 0; r < PILOT_REGS; r++) begin
      bit [31:0] value;
      value = regs.channel_regs[c][pilot_offset(r)];
      if (value != pilot_committed_regs[c][r]) changed = 1;
      pilot_committed_regs[c][r] = value;
    end
    if (!changed) begin
      if (pilot_locked[c][0] || pilot_locked[c][1])
        coverage.pilot_cg.sample(PILOT_POINT_COMMIT, 0, 2);
      return;
    end
    coverage.pilot_cg.sample(PILOT_POINT_COMMIT, 0, int'(pilot_locked[c][0] || pilot_locked[c][1]));
    pilot_search_read[c] = '{0, 0};
  endfunction

  // Backpropagation settings as the shadow registers hold them
  function dbp_cfg_t dbp_shadows(int c);
    dbp_cfg_t set;
    bit [31:0] value;
    set.en = regs.channel_regs[c][CH_DBP_CTRL][0];
    set.xi = regs.channel_regs[c][CH_DBP_XI][DBP_XI_W-1:0];
    for (int k = 0; k < DBP_TAPS; k++) begin
      value = regs.channel_regs[c][CH_DBP_OFFSETS[2+k/2]];
      set.taps[k] = value[16*(k%2)+:16];
    end
    return set;
  endfunction

  // --------------------------------------------------------------------------
  // Probe sideband: valid marks at the ADC interface and Farrow outputs, and
  // whole committed sets per block
  // --------------------------------------------------------------------------
  function void check_probes(int c, longint at);
    side_t side;
    side_t farrow;
    bit    expected;
    // The previous word is compared only when it was itself checked
    if (!bmj_tb_probe_hub::adcif_side[c].exists(at)) begin
      last_adcif_side[c] = '0;
      return;
    end
    side   = bmj_tb_probe_hub::adcif_side[c][at];
    farrow = bmj_tb_probe_hub::farrow_side[c][at];
    bmj_tb_probe_hub::adcif_side[c].delete(at);
    bmj_tb_probe_hub::farrow_side[c].delete(at);
    if (at - scoreboard[c].first_sample < cfg.latency + 2) begin
      last_adcif_side[c] = '0;
      return;
    end
    probe_valid_checked[c]++;
    expected = scoreboard[c].expected_valid(at, LAT_ADC_IF);
    if (side.valid !== expected) begin
      probe_valid_errors[c]++;
      if (probe_valid_errors[c] <= 5) begin
        tb_error($sformatf(
                 "channel %0d: ADC interface output valid %0d at %0d, expected %0d (%0d clocks after the port)",
                 c,
                 side.valid,
                 at,
                 expected,
                 LAT_ADC_IF
                 ));
      end
    end
    expected = scoreboard[c].expected_valid(at, farrow_offset);
    if (farrow.valid !== expected) begin
      probe_valid_errors[c]++;
      if (probe_valid_errors[c] <= 5) begin
        tb_error($sformatf(
                 "channel %0d: Farrow output valid %0d at %0d, expected %0d (%0d clocks after the port)",
                 c,
                 farrow.valid,
                 at,
                 expected,
                 farrow_offset
                 ));
      end
    end
    if (side.valid && last_adcif_side[c].valid && side.modulation != last_adcif_side[c].modulation) begin
      tb_info($sformatf(
              "channel %0d: modulation %0d from the word entered at %0d",
              c,
              side.modulation,
              at - LAT_ADC_IF
              ));
    end
    if (commit_check_on && side.valid) check_commit(c, at - LAT_ADC_IF, side);
    if (modulation_expect[c].exists(at - LAT_ADC_IF)) begin
      modulation_checked++;
      if (int'(side.modulation) != modulation_expect[c][at-LAT_ADC_IF]) begin
        tb_error($sformatf(
                 "channel %0d: word entered at %0d has modulation %0d, expected %0d",
                 c,
                 at - LAT_ADC_IF,
                 side.modulation,
                 modulation_expect[c][at-LAT_ADC_IF]
                 ));
      end
    end
    last_adcif_side[c] = side;
  endfunction

  // Backpropagation input: the valid mark DBP offset clocks after the port,
  // and the settings of one whole committed set, changing only on a first
  // word of a block
  function void check_dbp_input(int c, longint at);
    side_t    side;
    dbp_cfg_t set;
    bit       expected;
    longint   entered;
    int       newest_sure;
    int       newest_possible;
    bit       found;
    if (!bmj_tb_probe_hub::dbp_side[c].exists(at)) return;
    side = bmj_tb_probe_hub::dbp_side[c][at];
    set  = bmj_tb_probe_hub::dbp_cfg[c][at];
    bmj_tb_probe_hub::dbp_side[c].delete(at);
    bmj_tb_probe_hub::dbp_cfg[c].delete(at);
    // A word skipped after a reset, or a block's first word, valid or not,
    // starts a new comparison of the settings within a block
    if (side.first || (at - scoreboard[c].first_sample < cfg.latency + 2)) last_dbp_valid[c] = 0;
    if (at - scoreboard[c].first_sample < cfg.latency + 2) return;
    expected = scoreboard[c].expected_valid(at, dbp_offset);
    if (side.valid !== expected) begin
      dbp_cfg_errors[c]++;
      if (dbp_cfg_errors[c] <= 5)
        tb_error($sformatf(
                 "channel %0d: backpropagation input valid %0d at %0d, expected %0d (%0d clocks after the port)",
                 c,
                 side.valid,
                 at,
                 expected,
                 dbp_offset
                 ));
    end
    if (!side.valid) return;

    entered         = at - dbp_offset;
    newest_sure     = 0;
    newest_possible = 0;
    for (int k = 0; k < commits[c].size(); k++) begin
      if (commits[c][k].edge_done <= entered - cfg.block_clocks - 1) newest_sure = k;
      if (commits[c][k].edge_done <= entered - 2) newest_possible = k;
    end
    found = 0;
    for (int k = newest_sure; k <= newest_possible; k++) if (set == commits[c][k].dbp) found = 1;
    dbp_cfg_checked[c]++;
    if (!found) begin
      dbp_cfg_errors[c]++;
      if (dbp_cfg_errors[c] <= 5)
        tb_error($sformatf(
                 "channel %0d: word entered at %0d reaches backpropagation with EN %0d XI %0d taps %h, not commit %0d..%0d (EN %0d XI %0d taps %h)",
                 c,
                 entered,
                 set.en,
                 int'($signed(
                     set.xi
                 )),
                 set.taps,
                 newest_sure,
                 newest_possible,
                 commits[c][newest_possible].dbp.en,
                 int'($signed(
                     commits[c][newest_possible].dbp.xi
                 )),
                 commits[c][newest_possible].dbp.taps
                 ));
    end
    if (!side.first && last_dbp_valid[c] && set != last_dbp_cfg[c]) begin
      dbp_cfg_errors[c]++;
      if (dbp_cfg_errors[c] <= 5)
        tb_error($sformatf(
                 "channel %0d: backpropagation settings changed inside a block at word entered at %0d",
                 c,
                 entered
                 ));
    end
    last_dbp_cfg[c]   = set;
    last_dbp_valid[c] = 1;
  endfunction

  // The word that entered at edge entered carries one whole committed set:
  // the newest one completed at least a block and a clock before it, or a
  // newer one completed at least two clocks before it, because a COMMIT is
  // issued one clock after it completes.
  function void check_commit(int c, longint entered, side_t side);
    int newest_sure;
    int newest_possible;
    bit found;
    newest_sure     = 0;
    newest_possible = 0;
    for (int k = 0; k < commits[c].size(); k++) begin
      if (commits[c][k].edge_done <= entered - cfg.block_clocks - 1) newest_sure = k;
      if (commits[c][k].edge_done <= entered - 2) newest_possible = k;
    end
    found = 0;
    for (int k = newest_sure; k <= newest_possible; k++) begin
      if (side.fft_shift == commits[c][k].fft_shift && side.ifft_shift == commits[c][k].ifft_shift &&
          side.modulation == mod_e'(commits[c][k].modulation))
        found = 1;
    end
    commit_checked_words[c]++;
    if (!found) begin
      tb_error($sformatf(
               "channel %0d: word entered at %0d carries fft 0x%03h ifft 0x%03h mod %0d, not commit %0d..%0d",
               c,
               entered,
               side.fft_shift,
               side.ifft_shift,
               side.modulation,
               newest_sure,
               newest_possible
               ));
    end
    if (!side.first && last_adcif_side[c].valid &&
        (side.fft_shift != last_adcif_side[c].fft_shift || side.ifft_shift != last_adcif_side[c].ifft_shift ||
         side.modulation != last_adcif_side[c].modulation)) begin
      tb_error($sformatf(
               "channel %0d: settings changed inside a block at word entered at %0d", c, entered));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Helpers for tests
  // --------------------------------------------------------------------------
  task clocks(int count);
    repeat (count) @(port_vif.cb);
  endtask

  task wait_out_of_reset(int c);
    int guard;
    guard = 0;
    while (resets.in_reset[c] || resets.global_in_reset) begin
      @(port_vif.cb);
      guard++;
      if (guard > 10000) begin
        tb_error($sformatf("channel %0d never left reset", c));
        break;
      end
    end
  endtask

  // Global reset with every channel pin low, then release; the first access
  // completes in the first clock after the block leaves reset.
  task startup();
    bit     [31:0] rdata;
    bit            error;
    longint        release_edge;
    port_vif.cb.rst_n    <= 0;
    port_vif.cb.ch_rst_n <= '0;
    apb.idle();
    clocks(5);
    port_vif.cb.rst_n <= 1;
    release_edge = edge_now();
    apb.access_at(release_edge + 3, 0, REG_ID, 0, EXP_OK, rdata, error);
    if (rdata != ID_VALUE)
      tb_error($sformatf("ID read in the first clock after reset: 0x%08h", rdata));
    coverage.reset_cg.sample(RESET_GLOBAL, 0);
    port_vif.cb.ch_rst_n <= '1;
    for (int c = 0; c < cfg.num_channels; c++) wait_out_of_reset(c);
  endtask

  function void report();
    for (int c = 0; c < cfg.num_channels; c++) begin
      scoreboard[c].report();
      tb_info($sformatf(
              "channel %0d: probe valid marks checked on %0d clocks, %0d wrong; %0d words checked against commits",
              c,
              probe_valid_checked[c],
              probe_valid_errors[c],
              commit_checked_words[c]
              ));
      tb_info($sformatf(
              "channel %0d: backpropagation settings checked on %0d words, %0d wrong",
              c,
              dbp_cfg_checked[c],
              dbp_cfg_errors[c]
              ));
      bmj_tb_probe_hub::dbp[c].report();
      if (scoreboard[c].accepted_words > 0 && dbp_cfg_checked[c] == 0)
        tb_error($sformatf("channel %0d: no valid word reached the backpropagation input", c));
      if (scoreboard[c].accepted_words > 0 &&
          bmj_tb_probe_hub::dbp[c].words_exact + bmj_tb_probe_hub::dbp[c].words_rotated == 0)
        tb_error($sformatf("channel %0d: no backpropagation output compared", c));
    end
    tb_info($sformatf(
            "APB: %0d transfers checked against the register model, longest COMMIT wait %0d",
            regs.transfers_checked,
            apb.max_commit_wait
            ));
    tb_info($sformatf(
            "PILOT_STATUS: %0d polarization states checked against the pilot marks, %0d wrong",
            pilot_status_marked,
            pilot_status_errors
            ));
    coverage.report();
  endfunction
endclass
