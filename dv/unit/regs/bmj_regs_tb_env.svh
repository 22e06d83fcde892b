// ============================================================================
// bmj_regs_tb_env.svh
// APB driver, channel agents and monitor
// ============================================================================

// ----------------------------------------------------------------------------
// Environment: driver, agents and monitor
// ----------------------------------------------------------------------------
class tb_env;
  virtual bmj_regs_tb_if #(.NUM_CHANNELS(NC)) vif;
  tb_model model;
  tb_rand rng;

  // Agent controls
  bit reset_request[NC];
  bit soft_sampled[NC];
  int phase[NC];
  int period;
  int evt_mode[NC];  // 0 off, 1 random, 2 constant, 3 full
  int evt_percent;
  ch_evt_t evt_constant;
  int stat_mode;  // 0 reset values, 1 random, 2 reset values with stat_pilot
  logic [31:0] stat_pilot;
  bit monitor_on;
  bit preload_request;
  int preload_channel;
  logic [31:0] preload_value;
  int test_errors;
  longint burst_clocks;

  // Estimator stand-in: busy from a start to its result, and an error for a
  // start while busy, each one clock after the pulse it answers
  bit est_emulate[NC];
  bit est_force_error[NC];
  bit est_force_done[NC];
  int est_sweep_clocks;
  bit est_busy[NC];
  bit est_seen_start[NC];
  int est_countdown[NC];
  bit est_done_now[NC];
  bit est_error_now[NC];
  logic signed [DISP_W-1:0] est_result_disp[NC];
  logic [31:0] est_result_cost[NC];
  logic signed [15:0] est_result_freq[NC];
  logic [31:0] est_result_cycles[NC];
  logic [15:0] est_result_fft_ovf[NC];
  logic [15:0] est_result_ifft_ovf[NC];
  logic [15:0] est_next_fft_ovf[NC];
  logic [15:0] est_next_ifft_ovf[NC];

  localparam int EVT_OFF = 0;
  localparam int EVT_RANDOM = 1;
  localparam int EVT_CONSTANT = 2;
  localparam int EVT_FULL = 3;

  function new(virtual bmj_regs_tb_if #(.NUM_CHANNELS(NC)) vif, longint unsigned seed);
    this.vif = vif;
    model = new();
    rng = new(seed);
    period = BLOCK_CLOCKS;
    evt_percent = 10;
    stat_mode = 1;
    monitor_on = 1'b1;
    preload_request = 1'b0;
    evt_constant = '0;
    foreach (reset_request[c]) begin
      reset_request[c] = 1'b0;
      soft_sampled[c] = 1'b0;
      phase[c] = 0;
      evt_mode[c] = EVT_RANDOM;
      est_emulate[c] = 1'b0;
      est_force_error[c] = 1'b0;
      est_force_done[c] = 1'b0;
      est_busy[c] = 1'b0;
      est_seen_start[c] = 1'b0;
      est_countdown[c] = 0;
      est_done_now[c] = 1'b0;
      est_error_now[c] = 1'b0;
      est_result_disp[c] = '0;
      est_result_cost[c] = '0;
      est_result_freq[c] = '0;
      est_result_cycles[c] = '0;
      est_result_fft_ovf[c] = '0;
      est_result_ifft_ovf[c] = '0;
      est_next_fft_ovf[c] = '0;
      est_next_ifft_ovf[c] = '0;
    end
    est_sweep_clocks = 12;
  endfunction

  function void check(bit condition, string message);
    if (!condition) begin
      test_errors++;
      if (test_errors <= 20) $display("ERROR %0t: %s", $time, message);
    end
  endfunction

  function longint now_cycle();
    return longint'($time) / PERIOD;
  endfunction

  // ----------------------------------------------------------------------------
  // Agents, updated just after each rising edge like flops
  // ----------------------------------------------------------------------------
  function ch_evt_t random_event();
    ch_evt_t evt;
    evt = '0;
    evt.bank_swap = rng.chance(evt_percent);
    evt.fft_ovf = rng.chance(evt_percent);
    evt.ifft_ovf = rng.chance(evt_percent);
    evt.farrow_clamp = rng.chance(evt_percent);
    evt.word_invalid = rng.chance(evt_percent);
    if (rng.chance(evt_percent)) evt.slips = 8'(rng.word());
    if (rng.chance(evt_percent)) evt.fec_sats = 9'(rng.word());
    evt.est_done = rng.chance(evt_percent);
    evt.est_start_error = rng.chance(evt_percent);
    evt.dbp_sat = rng.chance(evt_percent);
    if (rng.chance(evt_percent)) evt.pilot_errors = 4'(rng.below(9));
    evt.pilot_lock = rng.chance(evt_percent);
    if (rng.chance(evt_percent)) evt.pilot_losses = 2'(1 + rng.below(2));
    return evt;
  endfunction

  // Every flag set and every count at its largest, the pilot counts at the
  // largest that a word can bring
  function ch_evt_t full_event();
    ch_evt_t evt;
    evt = '1;
    evt.pilot_errors = 4'd8;
    evt.pilot_losses = 2'd2;
    return evt;
  endfunction

  function ch_stat_t random_stat();
    ch_stat_t st;
    st.bank_valid = rng.chance(50);
    st.apply_busy = rng.chance(50);
    st.disp_active = DISP_W'(rng.word());
    st.ted_tau = 16'(rng.word());
    st.synth_word = 16'(rng.word());
    st.mimo_mode = eq_mode_e'(rng.below(3));
    st.mimo_updates = 16'(rng.word());
    st.foe_step = 16'(rng.word());
    st.est_busy = rng.chance(50);
    st.est_disp = DISP_W'(rng.word());
    st.est_cost = rng.word();
    st.est_freq = 16'(rng.word());
    st.est_cycles = rng.word();
    st.est_fft_ovf = rng.chance(50) ? 16'd0 : 16'(rng.word());
    st.est_ifft_ovf = rng.chance(50) ? 16'd0 : 16'(rng.word());
    st.pilot = rng.word();
    return st;
  endfunction

  function ch_stat_t reset_stat();
    ch_stat_t st;
    st = '0;
    st.synth_word = 16'h8000;
    return st;
  endfunction

  task run_agents();
    forever begin
      @(posedge vif.clk);
      #1;
      for (int c = 0; c < NC; c++) begin
        bit in_reset;
        in_reset = !vif.rst_n || reset_request[c] || soft_sampled[c];
        vif.ch_in_reset[c] = in_reset;
        if (in_reset) begin
          phase[c] = 0;
          vif.ch_boundary[c] = 1'b0;
        end else begin
          vif.ch_boundary[c] = (phase[c] % period) == (period - 1);
          phase[c] = (phase[c] + 1) % period;
        end
        case (evt_mode[c])
          EVT_RANDOM: vif.ch_evt[c] = random_event();
          EVT_CONSTANT: vif.ch_evt[c] = evt_constant;
          EVT_FULL: vif.ch_evt[c] = full_event();
          default: vif.ch_evt[c] = '0;
        endcase
        vif.ch_stat[c] = (stat_mode == 1) ? random_stat() : reset_stat();
        if (stat_mode == 2) vif.ch_stat[c].pilot = stat_pilot;
        if (est_emulate[c]) emulate_estimator(c, in_reset);
      end
    end
  endtask

  // Called just after an edge: answers the start seen in the clock before
  function void emulate_estimator(int c, bit in_reset);
    est_done_now[c]  = 1'b0;
    est_error_now[c] = 1'b0;
    if (in_reset) begin
      est_busy[c]      = 1'b0;
      est_countdown[c] = 0;
    end else begin
      if (est_countdown[c] == 1) begin
        est_done_now[c]        = 1'b1;
        est_result_disp[c]     = DISP_W'(rng.word());
        est_result_cost[c]     = rng.word();
        est_result_freq[c]     = 16'(rng.word());
        est_result_cycles[c]   = rng.word();
        est_result_fft_ovf[c]  = est_next_fft_ovf[c];
        est_result_ifft_ovf[c] = est_next_ifft_ovf[c];
        est_countdown[c]       = 0;
      end else if (est_countdown[c] > 1) begin
        est_countdown[c]--;
      end else if (est_busy[c]) begin
        est_busy[c] = 1'b0;
      end
      if (est_seen_start[c]) begin
        if (est_busy[c]) begin
          est_error_now[c] = 1'b1;
        end else begin
          est_busy[c]      = 1'b1;
          est_countdown[c] = est_sweep_clocks;
        end
      end
    end
    est_seen_start[c] = vif.ch_sweep_start[c] && !in_reset;
    vif.ch_evt[c].est_done = est_done_now[c] || est_force_done[c];
    vif.ch_evt[c].est_start_error = est_error_now[c] || est_force_error[c];
    vif.ch_stat[c].est_busy = est_busy[c];
    vif.ch_stat[c].est_disp = est_result_disp[c];
    vif.ch_stat[c].est_cost = est_result_cost[c];
    vif.ch_stat[c].est_freq = est_result_freq[c];
    vif.ch_stat[c].est_cycles = est_result_cycles[c];
    vif.ch_stat[c].est_fft_ovf = est_result_fft_ovf[c];
    vif.ch_stat[c].est_ifft_ovf = est_result_ifft_ovf[c];
  endfunction

  task run_monitor();
    tb_sample s;
    forever begin
      @(negedge vif.clk);
      for (int c = 0; c < NC; c++) soft_sampled[c] = vif.ch_soft_reset[c];
      if (!monitor_on) continue;
      s = new();
      s.cycle = now_cycle();
      s.rst_n = vif.rst_n;
      s.psel = vif.psel;
      s.penable = vif.penable;
      s.pwrite = vif.pwrite;
      s.paddr = vif.paddr;
      s.pwdata = vif.pwdata;
      s.pstrb = vif.pstrb;
      s.prdata = vif.prdata;
      s.pready = vif.pready;
      s.pslverr = vif.pslverr;
      s.irq = vif.irq;
      for (int c = 0; c < NC; c++) begin
        s.in_reset[c] = vif.ch_in_reset[c];
        s.boundary[c] = vif.ch_boundary[c];
        s.soft_reset[c] = vif.ch_soft_reset[c];
        s.apply[c] = vif.ch_apply[c];
        s.reinit[c] = vif.ch_mimo_reinit[c];
        s.sweep[c] = vif.ch_sweep_start[c];
        s.cfg[c] = vif.ch_cfg[c];
        s.disp[c] = vif.ch_disp[c];
        s.evt[c] = vif.ch_evt[c];
        s.stat[c] = vif.ch_stat[c];
      end
      model.step(s);
    end
  endtask

  // ----------------------------------------------------------------------------
  // APB driver, called 2 time units after a rising edge
  // ----------------------------------------------------------------------------
  task automatic transfer(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                          output logic [31:0] rdata, output bit error, output int waits,
                          output longint done_cycle);
    vif.psel    = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite  = write;
    vif.paddr   = addr;
    vif.pwdata  = write ? wdata : rng.word();
    vif.pstrb   = write ? strb : 4'h0;
    vif.pprot   = 3'(rng.word());
    @(posedge vif.clk);
    #2;
    vif.penable = 1'b1;
    waits = 0;
    forever begin
      @(negedge vif.clk);
      if (vif.pready) break;
      waits++;
    end
    rdata = vif.prdata;
    error = vif.pslverr;
    done_cycle = now_cycle();
    @(posedge vif.clk);
    #2;
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
  endtask

  task automatic write(logic [11:0] addr, logic [31:0] data, output bit error,
                       input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    int waits;
    longint done_cycle;
    transfer(1'b1, addr, data, strb, rdata, error, waits, done_cycle);
  endtask

  task automatic read(logic [11:0] addr, output logic [31:0] data, output bit error);
    int waits;
    longint done_cycle;
    transfer(1'b0, addr, '0, '0, data, error, waits, done_cycle);
  endtask

  task automatic idle(int clocks);
    if (clocks <= 0) return;
    repeat (clocks) @(posedge vif.clk);
    #2;
  endtask

  function logic [11:0] ch_addr(int c, logic [31:0] offset);
    return 12'(BMJ_CDE_CH_STRIDE * (c + 1) + offset);
  endfunction

  task automatic set_reset_request(int c, bit value);
    reset_request[c] = value;
  endtask

  // Clocks until the agent has the channel in the requested reset state
  task automatic wait_in_reset(int c, bit value);
    int guard;
    guard = 0;
    while (vif.ch_in_reset[c] !== value) begin
      idle(1);
      guard++;
      if (guard > 20) begin
        check(0, $sformatf("ch%0d never reached reset state %0b", c, value));
        return;
      end
    end
  endtask

  task automatic global_reset(int clocks);
    vif.rst_n = 1'b0;
    for (int c = 0; c < NC; c++) vif.ch_in_reset[c] = 1'b1;
    idle(clocks);
    vif.rst_n = 1'b1;
  endtask

  task automatic wait_phase(int c, int wanted);
    int guard;
    guard = 0;
    while ((vif.ch_in_reset[c] !== 1'b0) || ((phase[c] + period - 1) % period) != wanted) begin
      idle(1);
      guard++;
      if (guard > 64) begin
        check(0, "block phase never reached");
        return;
      end
    end
  endtask
endclass
