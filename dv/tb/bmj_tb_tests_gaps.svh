// ============================================================================
// bmj_tb_tests_gaps.svh
// Resets, APPLY and MIMO_REINIT against requests that meet
// ============================================================================

class bmj_tb_test_gaps extends bmj_tb_test;
  int gap_checks;

  // Channel accesses refused while the channel is in reset, and the others
  typedef enum int {
    KIND_STATUS_READ,
    KIND_APPLY_WRITE,
    KIND_COUNTER_READ,
    KIND_EST_STATUS_WRITE,
    KIND_CONFIG_WRITE,
    KIND_GLOBAL_WRITE
  } access_kind_e;

  localparam int KINDS = 6;
  localparam int CHANNEL_RELEASE = 5;  // edges from rst_n rising to a channel's release
  localparam int BLOCK_RELEASE = 2;  // edges from rst_n rising to the block's release
  localparam int UPDATE_WORDS = 16;
  localparam int UPDATE_DELAY = 84;  // last word of a period to the first word using its taps
  localparam int REINIT_SHOWN = 7;  // write edge to the first read that shows a reinit
  localparam int MODE_CMA = 0;
  localparam int MODE_DD = 2;
  localparam bit [31:0] MIMO_CTRL_RESET = 32'h000A_AA00;
  localparam bit [31:0] MIMO_FORCE_DD = MIMO_CTRL_RESET | 32'h10 | 32'(MODE_DD);

  function new(bmj_tb_env env);
    super.new(env);
    gap_checks = 0;
  endfunction

  function void gap_check(bit condition, string message);
    gap_checks++;
    if (!condition) tb_error(message);
  endfunction

  // --------------------------------------------------------------------------
  // Transfers driven on the pins
  // --------------------------------------------------------------------------
  // The agent flags any wait state outside a COMMIT, so transfers that wait
  // for rst_n are driven here
  task held_transfer(input bit write, input bit [11:0] address, input bit [31:0] wdata,
                     output bit [31:0] rdata, output bit error, output longint done_edge);
    int waits;
    env.apb.vif.cb.psel    <= 1;
    env.apb.vif.cb.penable <= 0;
    env.apb.vif.cb.pwrite  <= write;
    env.apb.vif.cb.paddr   <= address;
    env.apb.vif.cb.pwdata  <= wdata;
    env.apb.vif.cb.pstrb   <= write ? 4'hF : 4'h0;
    env.apb.vif.cb.pprot   <= 3'h0;
    @(env.apb.vif.cb);
    env.apb.vif.cb.penable <= 1;
    waits = 0;
    forever begin
      @(env.apb.vif.cb);
      if (env.apb.vif.cb.pready === 1'b1) break;
      waits++;
      if (waits > 100) begin
        tb_error($sformatf("APB 0x%03h: no pready after %0d clocks", address, waits));
        break;
      end
    end
    done_edge = edge_now();
    rdata     = env.apb.vif.cb.prdata;
    error     = env.apb.vif.cb.pslverr;
    env.apb.vif.cb.psel    <= 0;
    env.apb.vif.cb.penable <= 0;
  endtask

  function bit [11:0] kind_address(access_kind_e kind, int c);
    case (kind)
      KIND_STATUS_READ:      return ch_addr(c, CH_STATUS);
      KIND_APPLY_WRITE:      return ch_addr(c, CH_CMD);
      KIND_COUNTER_READ:     return ch_addr(c, CH_BANK_SWAPS);
      KIND_EST_STATUS_WRITE: return ch_addr(c, CH_EST_STATUS);
      KIND_CONFIG_WRITE:     return ch_addr(c, CH_FEC_SCALE);
      default:               return REG_SCRATCH;
    endcase
  endfunction

  function bit kind_write(access_kind_e kind);
    return kind != KIND_STATUS_READ && kind != KIND_COUNTER_READ;
  endfunction

  // Refused while the channel is in reset
  function bit kind_gated(access_kind_e kind);
    return kind != KIND_CONFIG_WRITE && kind != KIND_GLOBAL_WRITE;
  endfunction

  function bit [31:0] kind_data(access_kind_e kind);
    case (kind)
      KIND_APPLY_WRITE:      return CMD_APPLY;
      KIND_EST_STATUS_WRITE: return 32'h2;
      KIND_CONFIG_WRITE:     return 32'h0000_0071;
      default:               return 32'h1234_5678;
    endcase
  endfunction

  // A write to configuration or a global register lands on the reset state
  task check_landed(access_kind_e kind, int c);
    bit [31:0] value;
    if (kind == KIND_CONFIG_WRITE) begin
      env.apb.read(ch_addr(c, CH_FEC_SCALE), value);
      gap_check(value == kind_data(kind), $sformatf(
                "FEC_SCALE 0x%08h after a write held over rst_n", value));
    end else if (kind == KIND_GLOBAL_WRITE) begin
      env.apb.read(REG_SCRATCH, value);
      gap_check(value == kind_data(kind), $sformatf(
                "SCRATCH 0x%08h after a write held over rst_n", value));
    end
  endtask

  // --------------------------------------------------------------------------
  // Accesses in each of the first clocks after rst_n rises
  // --------------------------------------------------------------------------
  // The access phase is planned to end at the edge `offset` after rst_n rises.
  // The block holds it with pready low until its own release, and a channel
  // register refuses it until the channel's release edge.
  task access_after_release(access_kind_e kind, int c, int offset);
    bit     [31:0] rdata;
    bit            error;
    longint        done_edge;
    longint        release_edge;
    longint        expected_edge;
    bit            gated;
    env.apb.bus.get(1);
    @(env.port_vif.cb);
    #(CLK_PERIOD_PS / 4);
    env.port_vif.rst_n = 1'b0;
    env.clocks(3);
    release_edge = edge_now() + 2;
    fork
      begin
        while (edge_now() < release_edge) @(env.port_vif.cb);
        #(CLK_PERIOD_PS / 2);
        env.port_vif.rst_n = 1'b1;
      end
      begin
        while (edge_now() < release_edge + offset - 2) @(env.apb.vif.cb);
        held_transfer(kind_write(kind), kind_address(kind, c), kind_data(kind), rdata, error,
                      done_edge);
      end
    join
    env.apb.bus.put(1);
    expected_edge = release_edge + ((offset > BLOCK_RELEASE) ? offset : BLOCK_RELEASE + 1);
    gated = kind_gated(kind);
    gap_check(done_edge == expected_edge, $sformatf(
              "%s planned for edge %0d after rst_n rose completed at %0d, expected %0d",
              kind.name(),
              offset,
              done_edge - release_edge,
              expected_edge - release_edge
              ));
    gap_check(error == (gated && done_edge <= release_edge + CHANNEL_RELEASE), $sformatf(
              "%s completing at edge %0d after rst_n rose: pslverr %0b",
              kind.name(),
              done_edge - release_edge,
              error
              ));
    check_landed(kind, c);
    env.clocks(4);
  endtask

  // A transfer whose access phase is under way when rst_n asserts
  task access_across_assertion(access_kind_e kind, int c, bit [31:0] data);
    bit     [31:0] rdata;
    bit            error;
    longint        done_edge;
    longint        release_edge;
    bit            gated;
    env.apb.bus.get(1);
    @(env.port_vif.cb);
    fork
      begin
        // Setup phase in the next clock, rst_n falls inside the access phase
        @(env.port_vif.cb);
        #(CLK_PERIOD_PS / 4);
        env.port_vif.rst_n = 1'b0;
        env.clocks(4);
        release_edge = edge_now();
        #(CLK_PERIOD_PS / 2);
        env.port_vif.rst_n = 1'b1;
      end
      held_transfer(kind_write(kind), kind_address(kind, c), data, rdata, error, done_edge);
    join
    env.apb.bus.put(1);
    gated = kind_gated(kind);
    gap_check(done_edge == release_edge + BLOCK_RELEASE + 1, $sformatf(
              "%s under way at rst_n completed at edge %0d after rst_n rose, expected %0d",
              kind.name(),
              done_edge - release_edge,
              BLOCK_RELEASE + 1
              ));
    gap_check(error == gated, $sformatf("%s under way at rst_n: pslverr %0b", kind.name(), error));
    if (kind == KIND_CONFIG_WRITE) begin
      env.apb.read(ch_addr(c, CH_FEC_SCALE), rdata);
      gap_check(rdata == data, $sformatf("FEC_SCALE 0x%08h after a write held over rst_n", rdata));
    end
    env.clocks(8);
  endtask

  task run_global_reset_accesses();
    for (int offset = 1; offset <= CHANNEL_RELEASE + 2; offset++) begin
      for (int k = 0; k < KINDS; k++) begin
        access_after_release(access_kind_e'(k), (offset + k) % cfg.num_channels, offset);
      end
    end
    for (int c = 0; c < cfg.num_channels; c++) begin
      access_across_assertion(KIND_APPLY_WRITE, c, CMD_APPLY | CMD_COMMIT);
      access_across_assertion(KIND_APPLY_WRITE, c, CMD_COMMIT);
      access_across_assertion(KIND_STATUS_READ, c, 0);
      access_across_assertion(KIND_COUNTER_READ, c, 0);
      access_across_assertion(KIND_CONFIG_WRITE, c, 32'h0000_0055 + 32'(c));
    end
  endtask

  // --------------------------------------------------------------------------
  // First bank after a channel reset
  // --------------------------------------------------------------------------
  // Polls from the first access after release. The bank must start invalid
  // and become valid holding exactly the expected value.
  task check_first_bank(int c, int expected);
    bit [31:0] status;
    bit [31:0] active;
    int        polls;
    env.wait_out_of_reset(c);
    env.apb.read(ch_addr(c, CH_STATUS), status);
    gap_check(!status[0], $sformatf("channel %0d: bank valid in the first read after release", c));
    polls = 0;
    while (!status[0] && polls < 2000) begin
      env.apb.read(ch_addr(c, CH_STATUS), status);
      polls++;
    end
    env.apb.read(ch_addr(c, CH_DISP_ACTIVE), active);
    gap_check(status[0] && int'($signed(active)) == expected, $sformatf(
              "channel %0d: first bank after release %0d (valid %0b), expected %0d",
              c,
              int'($signed(
                  active
              )),
              status[0],
              expected
              ));
  endtask

  task pin_reset_with_command(int c, bit [31:0] command, int last_edge_offset,
                              expect_e expectation);
    bit     [31:0] rdata;
    bit            error;
    longint        start;
    env.port_vif.cb.ch_rst_n[c] <= 1'b0;
    start = edge_now();
    env.apb.access_at(start + last_edge_offset, 1, ch_addr(c, CH_CMD), command, expectation, rdata,
                      error);
    env.apb.read(ch_addr(c, CH_STATUS), rdata, EXP_ERR);
    env.clocks(rng.range(4, 20));
    env.port_vif.cb.ch_rst_n[c] <= 1'b1;
  endtask

  task run_apply_over_reset();
    int first;
    int dropped;
    int refused;
    int unapplied;
    bit [31:0] value;
    traffic(0.2, 90);
    for (int c = 0; c < cfg.num_channels; c++) begin
      first     = rng.range(-cfg.disp_max, cfg.disp_max);
      dropped   = rng.range(-cfg.disp_max - 3000, cfg.disp_max + 3000);
      refused   = rng.range(-cfg.disp_max, cfg.disp_max);
      unapplied = rng.range(-cfg.disp_max, cfg.disp_max);
      env.apb.write(ch_addr(c, CH_DISP), 32'(first));
      command(c, CMD_APPLY);
      wait_bank(c, clamp_disp(first));

      // APPLY in the last clock before the channel enters reset
      env.apb.write(ch_addr(c, CH_DISP), 32'(dropped));
      pin_reset_with_command(c, CMD_APPLY, 3, EXP_OK);
      check_first_bank(c, clamp_disp(dropped));

      // APPLY in the first clock in reset is refused and leaves the value
      env.apb.write(ch_addr(c, CH_DISP), 32'(refused));
      pin_reset_with_command(c, CMD_APPLY, 4, EXP_ERR);
      check_first_bank(c, clamp_disp(dropped));

      // DISP written with no APPLY before a soft reset
      env.apb.write(ch_addr(c, CH_DISP), 32'(unapplied));
      env.apb.write(ch_addr(c, CH_CTRL), 32'h1);
      env.clocks(rng.range(4, 20));
      env.apb.write(ch_addr(c, CH_CTRL), 32'h0);
      check_first_bank(c, clamp_disp(dropped));
      env.apb.read(ch_addr(c, CH_DISP), value);
      gap_check(int'($signed(value)) == unapplied, $sformatf(
                "channel %0d: DISP %0d after reset, written %0d", c, int'($signed(value)), unapplied
                ));
    end
    for (int c = 0; c < NUM_CHANNELS_MAX; c++) env.adc[c].source = SRC_IDLE;
    env.clocks(cfg.latency + 8);
  endtask

  // --------------------------------------------------------------------------
  // MIMO_REINIT against updates and a forced mode
  // --------------------------------------------------------------------------
  task read_at(longint at, bit [11:0] address, output bit [31:0] value);
    bit error;
    env.apb.access_at(at, 0, address, 0, EXP_OK, value, error);
  endtask

  // Reads of MIMO_COUNT from `first` to `last` edges after the command, every
  // word valid. Zero from REINIT_SHOWN until the first update lands.
  task reinit_count_trial(int c, int first, int last);
    longint        at;
    bit     [31:0] value;
    int            lands;
    bit            error;
    lands = REINIT_SHOWN + UPDATE_WORDS - 1 + UPDATE_DELAY;
    at = edge_now() + 4 + rng.range(0, UPDATE_WORDS - 1);
    env.apb.access_at(at, 1, ch_addr(c, CH_CMD), CMD_MIMO_REINIT, EXP_OK, value, error);
    for (int offset = first; offset <= last; offset += 2) begin
      read_at(at + offset, ch_addr(c, CH_MIMO_COUNT), value);
      if (offset < REINIT_SHOWN) begin
        gap_check(value != 0, $sformatf(
                  "channel %0d: MIMO_COUNT zero %0d edges after MIMO_REINIT", c, offset));
      end else if (offset < lands) begin
        gap_check(value == 0, $sformatf(
                  "channel %0d: MIMO_COUNT %0d read %0d edges after MIMO_REINIT, expected 0",
                  c,
                  value,
                  offset
                  ));
      end else begin
        gap_check(value == 1, $sformatf(
                  "channel %0d: MIMO_COUNT %0d read %0d edges after MIMO_REINIT, expected 1",
                  c,
                  value,
                  offset
                  ));
      end
    end
    env.clocks(rng.range(20, 60));
  endtask

  task reinit_mode_trial(int c, bit [31:0] command, int first, int last, int mode_before);
    longint        at;
    bit     [31:0] value;
    int            mode;
    int            takes_over;
    bit            error;
    takes_over = REINIT_SHOWN + UPDATE_WORDS;
    at = edge_now() + 4 + rng.range(0, UPDATE_WORDS - 1);
    env.apb.access_at(at, 1, ch_addr(c, CH_CMD), command, EXP_OK, value, error);
    for (int offset = first; offset <= last; offset += 2) begin
      int expected;
      read_at(at + offset, ch_addr(c, CH_STATUS), value);
      mode = int'(value[5:4]);
      expected = (offset < REINIT_SHOWN) ? mode_before : (offset < takes_over) ? MODE_CMA : MODE_DD;
      gap_check(mode == expected, $sformatf(
                "channel %0d: MIMO_MODE %0d read %0d edges after command 0x%0h, expected %0d",
                c,
                mode,
                offset,
                command,
                expected
                ));
    end
    env.clocks(rng.range(20, 60));
  endtask

  task run_mimo_reinit();
    bit [31:0] value;
    traffic(0.0, 90);
    env.clocks(400);
    for (int c = 0; c < cfg.num_channels; c++) begin
      env.apb.read(ch_addr(c, CH_MIMO_COUNT), value);
      gap_check(value >= 3, $sformatf("channel %0d: MIMO_COUNT %0d under traffic", c, value));
      repeat (4) begin
        reinit_count_trial(c, REINIT_SHOWN, REINIT_SHOWN + 74);
        env.clocks(100);
        reinit_count_trial(c, REINIT_SHOWN - 1, REINIT_SHOWN + 75);
        env.clocks(100);
      end

      // Forced DD committed by the same write, then a reinit under the force
      env.apb.write(ch_addr(c, CH_MIMO_CTRL), MIMO_FORCE_DD);
      reinit_mode_trial(c, CMD_COMMIT | CMD_MIMO_REINIT, REINIT_SHOWN,
                        REINIT_SHOWN + UPDATE_WORDS + 2, MODE_CMA);
      repeat (3) begin
        reinit_mode_trial(c, CMD_MIMO_REINIT, REINIT_SHOWN - 1, REINIT_SHOWN + UPDATE_WORDS + 1,
                          MODE_DD);
        reinit_mode_trial(c, CMD_MIMO_REINIT, REINIT_SHOWN, REINIT_SHOWN + UPDATE_WORDS + 2,
                          MODE_DD);
      end
      env.apb.write(ch_addr(c, CH_MIMO_CTRL), MIMO_CTRL_RESET);
      command(c, CMD_COMMIT | CMD_MIMO_REINIT);
    end
  endtask

  task body();
    run_global_reset_accesses();
    run_apply_over_reset();
    run_mimo_reinit();
    tb_info($sformatf("gaps: %0d checks", gap_checks));
  endtask
endclass

function automatic bmj_tb_test create_gaps_test(string name, bmj_tb_env env);
  bmj_tb_test_gaps gaps;
  if (name != "gaps") return null;
  gaps = new(env);
  return gaps;
endfunction
