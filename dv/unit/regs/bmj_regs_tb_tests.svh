// ============================================================================
// bmj_regs_tb_tests.svh
// Directed and random register block tests
// ============================================================================

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
class tb_tests extends tb_env;

  function new(virtual bmj_regs_tb_if #(.NUM_CHANNELS(NC)) vif, longint unsigned seed);
    super.new(vif, seed);
  endfunction

  // ----------------------------------------------------------------------------
  // Directed tests
  // ----------------------------------------------------------------------------
  task automatic test_reset_values();
    logic [31:0] data;
    bit error;
    logic [31:0] want;
    stat_mode = 0;
    foreach (evt_mode[c]) evt_mode[c] = EVT_OFF;
    global_reset(3);
    idle(2);

    read(BMJ_CDE_ID_OFFSET, data, error);
    check(!error && data == BMJ_CDE_ID_RESET, $sformatf("ID %08h", data));
    read(BMJ_CDE_VERSION_OFFSET, data, error);
    check(!error && data == BMJ_CDE_VERSION_RESET, $sformatf("VERSION %08h", data));
    read(BMJ_CDE_BUILD_OFFSET, data, error);
    want = SMALL ? BMJ_CDE_BUILD_RESET_SMALL : BMJ_CDE_BUILD_RESET_LARGE;
    check(!error && data == want, $sformatf("BUILD %08h", data));
    check(field(data, BMJ_CDE_BUILD_NUM_CHANNELS_SHIFT, BMJ_CDE_BUILD_NUM_CHANNELS_MASK) == NC,
          "BUILD channel count");
    read(BMJ_CDE_DISP_MAX_OFFSET, data, error);
    check(!error && data == 32'(DISP_MAX), $sformatf("DISP_MAX %08h", data));
    read(BMJ_CDE_LATENCY_OFFSET, data, error);
    check(!error && data == 32'(TB_LATENCY), $sformatf("LATENCY %08h", data));
    read(BMJ_CDE_IRQ_STATUS_OFFSET, data, error);
    check(!error && data == BMJ_CDE_IRQ_STATUS_RESET, "IRQ_STATUS reset");
    read(BMJ_CDE_IRQ_ENABLE_OFFSET, data, error);
    check(!error && data == BMJ_CDE_IRQ_ENABLE_RESET, "IRQ_ENABLE reset");
    read(BMJ_CDE_SCRATCH_OFFSET, data, error);
    check(!error && data == BMJ_CDE_SCRATCH_RESET, "SCRATCH reset");
    read(BMJ_CDE_IRQ2_STATUS_OFFSET, data, error);
    check(!error && data == BMJ_CDE_IRQ2_STATUS_RESET, "IRQ2_STATUS reset");
    read(BMJ_CDE_IRQ2_ENABLE_OFFSET, data, error);
    check(!error && data == BMJ_CDE_IRQ2_ENABLE_RESET, "IRQ2_ENABLE reset");

    for (int c = 0; c < NC; c++) begin
      read(ch_addr(c, BMJ_CDE_CH_CTRL_OFFSET), data, error);
      check(!error && data == BMJ_CDE_CH_CTRL_RESET, "CTRL reset");
      read(ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), data, error);
      check(!error && data == BMJ_CDE_CH_CMD_RESET, "CMD reads zero");
      read(ch_addr(c, BMJ_CDE_CH_DISP_OFFSET), data, error);
      check(!error && data == BMJ_CDE_CH_DISP_RESET, "DISP reset");
      for (int r = 0; r < NUM_SHADOWS; r++) begin
        read(ch_addr(c, model.shadow_offset[r]), data, error);
        check(!error && data == model.shadow_reset[r], $sformatf(
              "ch%0d shadow %02h reset %08h", c, model.shadow_offset[r], data));
      end
      read(ch_addr(c, BMJ_CDE_CH_STATUS_OFFSET), data, error);
      check(!error && data == BMJ_CDE_CH_STATUS_RESET, "STATUS reset");
      read(ch_addr(c, BMJ_CDE_CH_DISP_ACTIVE_OFFSET), data, error);
      check(!error && data == BMJ_CDE_CH_DISP_ACTIVE_RESET, "DISP_ACTIVE reset");
      read(ch_addr(c, BMJ_CDE_CH_TED_TAU_OFFSET), data, error);
      check(!error && data == BMJ_CDE_CH_TED_TAU_RESET, "TED_TAU reset");
      read(ch_addr(c, BMJ_CDE_CH_SYNTH_OFFSET), data, error);
      check(!error && data == BMJ_CDE_CH_SYNTH_RESET, "SYNTH reset");
      read(ch_addr(c, BMJ_CDE_CH_FOE_STEP_OFFSET), data, error);
      check(!error && data == BMJ_CDE_CH_FOE_STEP_RESET, "FOE_STEP reset");
      read(ch_addr(c, BMJ_CDE_CH_MIMO_COUNT_OFFSET), data, error);
      check(!error && data == BMJ_CDE_CH_MIMO_COUNT_RESET, "MIMO_COUNT reset");
      read(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), data, error);
      check(!error && data == BMJ_CDE_CH_EST_STATUS_RESET, "EST_STATUS reset");
      read(ch_addr(c, BMJ_CDE_CH_EST_DISP_OFFSET), data, error);
      check(!error && data == BMJ_CDE_CH_EST_DISP_RESET, "EST_DISP reset");
      read(ch_addr(c, BMJ_CDE_CH_EST_COST_OFFSET), data, error);
      check(!error && data == BMJ_CDE_CH_EST_COST_RESET, "EST_COST reset");
      read(ch_addr(c, BMJ_CDE_CH_EST_FREQ_OFFSET), data, error);
      check(!error && data == BMJ_CDE_CH_EST_FREQ_RESET, "EST_FREQ reset");
      read(ch_addr(c, BMJ_CDE_CH_EST_CYCLES_OFFSET), data, error);
      check(!error && data == BMJ_CDE_CH_EST_CYCLES_RESET, "EST_CYCLES reset");
      read(ch_addr(c, BMJ_CDE_CH_EST_OVF_OFFSET), data, error);
      check(!error && data == BMJ_CDE_CH_EST_OVF_RESET, "EST_OVF reset");
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        read(ch_addr(c, model.counter_offset[i]), data, error);
        check(!error && data == 0, "counter reset");
      end
      // Active set after reset is the reset set
      check(vif.ch_cfg[c] == bmj_pkg::cfg_reset($clog2(FFT_POINTS)), "ch_cfg after reset");
    end
    stat_mode = 1;
  endtask

  // Every mapped register with random data and strobes, read back
  task automatic test_access_types();
    logic [31:0] data;
    logic [31:0] value_before;
    bit error;
    for (int pass = 0; pass < 4; pass++) begin
      for (int page = 0; page <= NC; page++) begin
        for (int word = 0; word < 64; word++) begin
          logic [11:0] addr;
          logic [31:0] value;
          logic [3:0] strb;
          kind_e kind;
          logic [31:0] access;
          int c;
          int index;
          addr = 12'(page * 256 + word * 4);
          model.decode(addr, kind, access, c, index);
          if (kind == K_NONE || kind == K_CTRL || kind == K_CMD) continue;
          value = (pass == 0) ? 32'hFFFF_FFFF : (pass == 1) ? 32'h0 : rng.word();
          strb  = (pass < 2) ? 4'hF : 4'(rng.word());
          read(addr, value_before, error);
          write(addr, value, error, strb);
          check(error == (access == BMJ_CDE_ACCESS_RO), $sformatf("write error at %03h", addr));
          read(addr, data, error);
          check(!error, $sformatf("read error at %03h", addr));
          if (access == BMJ_CDE_ACCESS_RO && kind != K_STATUS && kind != K_DISP_ACTIVE
              && kind != K_TED_TAU && kind != K_SYNTH && kind != K_FOE_STEP
              && kind != K_MIMO_COUNT && kind != K_IRQ_STATUS && kind != K_EST_DISP
              && kind != K_EST_COST && kind != K_EST_FREQ && kind != K_EST_CYCLES
              && kind != K_EST_OVF && kind != K_PILOT_STATUS) begin
            check(data == value_before, $sformatf("read-only %03h changed", addr));
          end
        end
      end
    end
    // Scratch, one byte lane at a time
    write(BMJ_CDE_SCRATCH_OFFSET, 32'h0, error);
    for (int b = 0; b < 4; b++) begin
      write(BMJ_CDE_SCRATCH_OFFSET, 32'hA5A5_A5A5, error, 4'(1 << b));
      read(BMJ_CDE_SCRATCH_OFFSET, data, error);
      check(data == (32'hA5A5_A5A5 & ((32'h1 << (8 * (b + 1))) - 1)), $sformatf(
            "SCRATCH strobe %0d %08h", b, data));
    end
    write(BMJ_CDE_SCRATCH_OFFSET, 32'h1234_5678, error, 4'h0);
    read(BMJ_CDE_SCRATCH_OFFSET, data, error);
    check(data == 32'hA5A5_A5A5, "zero-strobe write changed SCRATCH");
    // DISP reads sign-extended
    write(ch_addr(0, BMJ_CDE_CH_DISP_OFFSET), 32'h0002_0001, error);
    read(ch_addr(0, BMJ_CDE_CH_DISP_OFFSET), data, error);
    check(data == 32'hFFFE_0001, $sformatf("DISP sign extension %08h", data));
  endtask

  // Every word address, read and write, and some unaligned ones
  task automatic test_unmapped();
    logic [31:0] data;
    bit error;
    for (int a = 0; a < 4096; a += 4) begin
      kind_e kind;
      logic [31:0] access;
      int c;
      int index;
      model.decode(12'(a), kind, access, c, index);
      read(12'(a), data, error);
      check(error == (kind == K_NONE), $sformatf("read %03h error %0b", a, error));
      if (kind == K_NONE) begin
        write(12'(a), rng.word(), error, 4'(rng.word()));
        check(error, $sformatf("unmapped write %03h accepted", a));
      end
    end
    for (int i = 0; i < 64; i++) begin
      logic [11:0] addr;
      addr = 12'(rng.word());
      if (addr[1:0] == 0) addr[0] = 1'b1;
      read(addr, data, error);
      check(error, $sformatf("unaligned read %03h accepted", addr));
      write(addr, rng.word(), error);
      check(error, $sformatf("unaligned write %03h accepted", addr));
    end
  endtask

  // Commands and status reads while the channel is in reset
  task automatic test_channel_reset_errors(bit by_soft_reset);
    logic [31:0] data;
    bit error;
    for (int c = 0; c < NC; c++) begin
      if (by_soft_reset) begin
        write(ch_addr(c, BMJ_CDE_CH_CTRL_OFFSET), BMJ_CDE_CH_CTRL_SOFT_RESET_MASK, error);
        check(!error, "CTRL write");
      end else begin
        set_reset_request(c, 1'b1);
      end
      wait_in_reset(c, 1'b1);
      for (int bit_index = 0; bit_index < CMD_W; bit_index++) begin
        write(ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), 32'h1 << bit_index, error);
        check(error, $sformatf("command bit %0d in reset accepted", bit_index));
      end
      write(ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), 32'h0, error, 4'h0);
      check(error, "empty command in reset accepted");
      read(ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), data, error);
      check(!error && data == 0, "CMD read in reset");
      read(ch_addr(c, BMJ_CDE_CH_STATUS_OFFSET), data, error);
      check(error, "STATUS read in reset accepted");
      for (int o = 'h44; o <= 'h54; o += 4) begin
        read(ch_addr(c, o), data, error);
        check(error, $sformatf("status %02h read in reset accepted", o));
      end
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        read(ch_addr(c, model.counter_offset[i]), data, error);
        check(error, "counter read in reset accepted");
      end
      for (int o = 'h80; o <= 'h94; o += 4) begin
        read(ch_addr(c, o), data, error);
        check(error, $sformatf("estimator %02h read in reset accepted", o));
      end
      write(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), BMJ_CDE_CH_EST_STATUS_START_ERROR_MASK,
            error);
      check(error, "EST_STATUS clear in reset accepted");
      // Configuration stays readable and writable
      write(ch_addr(c, BMJ_CDE_CH_FEC_SCALE_OFFSET), 32'h0000_0123, error);
      check(!error, "shadow write in reset refused");
      read(ch_addr(c, BMJ_CDE_CH_FEC_SCALE_OFFSET), data, error);
      check(!error && data == 32'h123, "shadow read in reset");
      write(ch_addr(c, BMJ_CDE_CH_DISP_OFFSET), 32'h0000_0100, error);
      check(!error, "DISP write in reset refused");
      read(ch_addr(c, BMJ_CDE_CH_CTRL_OFFSET), data, error);
      check(!error && data == 32'(by_soft_reset), "CTRL read in reset");
      // Other channels are unaffected
      for (int other = 0; other < NC; other++) begin
        if (other == c) continue;
        read(ch_addr(other, BMJ_CDE_CH_STATUS_OFFSET), data, error);
        check(!error, "other channel status refused");
      end
      if (by_soft_reset) begin
        write(ch_addr(c, BMJ_CDE_CH_CTRL_OFFSET), 32'h0, error);
      end else begin
        set_reset_request(c, 1'b0);
      end
      wait_in_reset(c, 1'b0);
    end
  endtask

  // An access whose access phase is the first clock after the channel's reset ends
  task automatic test_first_clock_after_channel_reset();
    logic [31:0] data;
    bit error;
    int waits;
    longint done;
    for (int c = 0; c < NC; c++) begin
      for (int op = 0; op < 11; op++) begin
        set_reset_request(c, 1'b1);
        wait_in_reset(c, 1'b1);
        idle(2);
        // Released now, so the agent drops ch_in_reset at the next edge,
        // which is the access phase of this transfer
        set_reset_request(c, 1'b0);
        case (op)
          0:
          transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_APPLY_MASK, 4'hF, data,
                   error, waits, done);
          1:
          transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_COMMIT_MASK, 4'hF, data,
                   error, waits, done);
          2:
          transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_SNAPSHOT_MASK, 4'hF,
                   data, error, waits, done);
          3:
          transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET),
                   BMJ_CDE_CH_CMD_SNAPSHOT_MASK | BMJ_CDE_CH_CMD_CLEAR_MASK, 4'hF, data, error,
                   waits, done);
          4:
          transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_MIMO_REINIT_MASK, 4'hF,
                   data, error, waits, done);
          5: transfer(1'b0, ch_addr(c, BMJ_CDE_CH_STATUS_OFFSET), '0, '0, data, error, waits, done);
          6:
          transfer(1'b0, ch_addr(c, BMJ_CDE_CH_FEC_SATS_OFFSET), '0, '0, data, error, waits, done);
          7: transfer(1'b0, ch_addr(c, BMJ_CDE_CH_SYNTH_OFFSET), '0, '0, data, error, waits, done);
          8:
          transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_SWEEP_START_MASK, 4'hF,
                   data, error, waits, done);
          9:
          transfer(1'b0, ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), '0, '0, data, error, waits,
                   done);
          default:
          transfer(1'b0, ch_addr(c, BMJ_CDE_CH_EST_DISP_OFFSET), '0, '0, data, error, waits, done);
        endcase
        // The pulse follows the accepted SWEEP_START by one clock
        if (op == 8) begin
          check(vif.ch_sweep_start[c] == 1'b1, "SWEEP_START in first clock not issued");
          @(posedge vif.clk);
          #1;
          check(vif.ch_sweep_start[c] == 1'b0, "ch_sweep_start longer than one clock");
        end
        check(!error && waits == 0, $sformatf("ch%0d op %0d in first clock: error %0b", c, op, error
              ));
        idle(6);
      end
    end
  endtask

  // Accesses around the end of the global reset
  task automatic test_first_clock_after_global_reset();
    logic [31:0] data;
    bit error;
    int waits;
    longint done;
    // Setup phase in reset, access phase in the first clock out of reset
    vif.rst_n = 1'b0;
    for (int c = 0; c < NC; c++) vif.ch_in_reset[c] = 1'b1;
    idle(3);
    fork
      transfer(1'b1, BMJ_CDE_SCRATCH_OFFSET, 32'hCAFE_0001, 4'hF, data, error, waits, done);
      begin
        idle(1);
        vif.rst_n = 1'b1;
      end
    join
    check(!error && waits == 0, $sformatf(
          "write across reset release: error %0b waits %0d", error, waits));
    read(BMJ_CDE_SCRATCH_OFFSET, data, error);
    check(data == 32'hCAFE_0001, "write across reset release lost");
    // Setup phase in the first clock out of reset
    global_reset(3);
    read(BMJ_CDE_ID_OFFSET, data, error);
    check(!error && data == BMJ_CDE_ID_RESET, "ID read in first clock");
    global_reset(3);
    write(BMJ_CDE_SCRATCH_OFFSET, 32'h5A5A_0002, error);
    check(!error, "SCRATCH write in first clock");
    read(BMJ_CDE_SCRATCH_OFFSET, data, error);
    check(data == 32'h5A5A_0002, "SCRATCH after first-clock write");
    // A transfer held through a whole reset, then completed
    vif.rst_n = 1'b0;
    for (int c = 0; c < NC; c++) vif.ch_in_reset[c] = 1'b1;
    fork
      transfer(1'b0, BMJ_CDE_SCRATCH_OFFSET, '0, '0, data, error, waits, done);
      begin
        idle(5);
        vif.rst_n = 1'b1;
      end
    join
    check(!error && data == 0 && waits >= 4, "read held through reset");
  endtask

  // COMMIT held with PREADY low, at every block phase
  task automatic test_commit_phases();
    logic [31:0] data;
    bit error;
    int waits;
    longint done;
    int seen[8];
    int c;
    foreach (seen[i]) seen[i] = 0;
    c = NC - 1;
    for (int start = 0; start < period; start++) begin
      for (int gap = 0; gap < 3; gap++) begin
        logic [31:0] first_value;
        logic [31:0] second_value;
        first_value  = 32'(rng.word()) & BMJ_CDE_CH_FEC_SCALE_VALUE_MASK;
        second_value = 32'(rng.word()) & BMJ_CDE_CH_FEC_SCALE_VALUE_MASK;
        write(ch_addr(c, BMJ_CDE_CH_FEC_SCALE_OFFSET), first_value, error);
        wait_phase(c, start);
        transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_COMMIT_MASK, 4'hF, data,
                 error, waits, done);
        check(!error && waits == 0, "first COMMIT waited");
        idle(gap);
        transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_COMMIT_MASK, 4'hF, data,
                 error, waits, done);
        check(!error, "second COMMIT error");
        check(waits <= BLOCK_CLOCKS, $sformatf("COMMIT waited %0d clocks", waits));
        if (waits < 8) seen[waits]++;
        // The first set is live by the time the second COMMIT completes
        check(vif.ch_cfg[c].fec_scale == 16'(first_value), $sformatf(
              "first set not live: %04h vs %04h", vif.ch_cfg[c].fec_scale, first_value));
        // Shadow write after the held COMMIT stays out of its set
        write(ch_addr(c, BMJ_CDE_CH_FEC_SCALE_OFFSET), second_value, error);
        idle(period + 1);
        check(vif.ch_cfg[c].fec_scale == 16'(first_value), "shadow write entered a held set");
        read(ch_addr(c, BMJ_CDE_CH_STATUS_OFFSET), data, error);
        check(!error && !data[BMJ_CDE_CH_STATUS_COMMIT_PENDING_SHIFT], "COMMIT_PENDING stuck");
      end
    end
    if (period == 4) begin
      check(seen[0] > 0 && seen[1] > 0 && seen[2] > 0, $sformatf(
            "COMMIT waits not all seen: %0d %0d %0d", seen[0], seen[1], seen[2]));
    end else if (period == 1) begin
      check(seen[0] == 3, "COMMIT waited with a one-clock block");
    end
    $display("commit phases, period %0d: waits 0/1/2/3 seen %0d/%0d/%0d/%0d", period, seen[0],
             seen[1], seen[2], seen[3]);
  endtask

  // A shadow write right after COMMIT stays out of the committed set
  task automatic test_shadow_after_commit();
    logic [31:0] data;
    bit error;
    for (int c = 0; c < NC; c++) begin
      write(ch_addr(c, BMJ_CDE_CH_TED_CTRL_OFFSET), 32'h0100_2233, error);
      write(ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_COMMIT_MASK, error);
      write(ch_addr(c, BMJ_CDE_CH_TED_CTRL_OFFSET), 32'h0201_4455, error);
      idle(2 * period + 2);
      check(
          vif.ch_cfg[c].ted_window == 8'h33 && vif.ch_cfg[c].ted_ff_en == 1'b1
            && vif.ch_cfg[c].ted_loop_en == 1'b0,
          "shadow write entered the committed set");
      write(ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_COMMIT_MASK, error);
      idle(2 * period + 2);
      check(vif.ch_cfg[c].ted_window == 8'h55 && vif.ch_cfg[c].ted_loop_en == 1'b1,
            "second COMMIT not applied");
    end
  endtask

  // COMMIT pending, and COMMIT held, as the channel enters reset
  task automatic test_commit_into_reset();
    logic [31:0] data;
    bit error;
    int waits;
    longint done;
    int c;
    c = 0;
    // Pending set moves into the active set as the reset asserts
    wait_phase(c, period - 1);
    write(ch_addr(c, BMJ_CDE_CH_FEC_SCALE_OFFSET), 32'h0000_0AB1, error);
    fork
      transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_COMMIT_MASK, 4'hF, data,
               error, waits, done);
      begin
        idle(1);
        set_reset_request(c, 1'b1);
      end
    join
    check(!error, "COMMIT value_before reset refused");
    wait_in_reset(c, 1'b1);
    idle(1);
    check(vif.ch_cfg[c].fec_scale == 16'h0AB1, "pending set not live after reset entry");
    set_reset_request(c, 1'b0);
    wait_in_reset(c, 1'b0);
    read(ch_addr(c, BMJ_CDE_CH_STATUS_OFFSET), data, error);
    check(!error && !data[BMJ_CDE_CH_STATUS_COMMIT_PENDING_SHIFT], "COMMIT_PENDING after reset");
    check(vif.ch_cfg[c].fec_scale == 16'h0AB1, "committed set lost over reset");

    if (period < 4) return;
    // A COMMIT held behind a pending set sees the channel enter reset. The
    // first COMMIT completes in the boundary clock, so the next boundary
    // is a whole block away.
    write(ch_addr(c, BMJ_CDE_CH_FEC_SCALE_OFFSET), 32'h0000_0AB2, error);
    wait_phase(c, period - 2);
    transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_COMMIT_MASK, 4'hF, data, error,
             waits, done);
    check(!error && waits == 0, "COMMIT in the boundary clock");
    fork
      transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET),
               BMJ_CDE_CH_CMD_COMMIT_MASK | BMJ_CDE_CH_CMD_APPLY_MASK, 4'hF, data, error, waits,
               done);
      begin
        idle(1);
        set_reset_request(c, 1'b1);
      end
    join
    check(error && waits == 1, $sformatf("held COMMIT into reset: error %0b waits %0d", error, waits
          ));
    idle(1);
    check(vif.ch_cfg[c].fec_scale == 16'h0AB2, $sformatf(
          "pending set under a held COMMIT: %04h", vif.ch_cfg[c].fec_scale));
    write(ch_addr(c, BMJ_CDE_CH_FEC_SCALE_OFFSET), 32'h0000_0AB4, error);
    set_reset_request(c, 1'b0);
    wait_in_reset(c, 1'b0);
    read(ch_addr(c, BMJ_CDE_CH_STATUS_OFFSET), data, error);
    check(!error && !data[BMJ_CDE_CH_STATUS_COMMIT_PENDING_SHIFT], "refused COMMIT pending");
    idle(2 * period);
    check(vif.ch_cfg[c].fec_scale == 16'h0AB2, "refused COMMIT took effect");
  endtask

  // SNAPSHOT, with and without CLEAR, while an event arrives every clock
  task automatic test_snapshot_events();
    logic [31:0] data;
    bit error;
    int waits;
    longint t1, t2, t3, t4, t5, t6;
    logic [31:0] s1[NUM_COUNTERS], s2[NUM_COUNTERS], s3[NUM_COUNTERS];
    logic [31:0] s4[NUM_COUNTERS], s5[NUM_COUNTERS];
    longint unsigned k[NUM_COUNTERS];
    int c;
    c = NC - 1;
    evt_constant = '0;
    evt_constant.bank_swap = 1'b1;
    evt_constant.ifft_ovf = 1'b1;
    evt_constant.farrow_clamp = 1'b1;
    evt_constant.word_invalid = 1'b1;
    evt_constant.slips = 8'd3;
    evt_constant.fec_sats = 9'd5;
    evt_constant.dbp_sat = 1'b1;
    evt_constant.pilot_errors = 4'd8;
    evt_constant.pilot_losses = 2'd1;
    k = '{1, 0, 1, 1, 1, 3, 5, 1, 8, 1};
    evt_mode[c] = EVT_CONSTANT;
    idle(5);
    transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_SNAPSHOT_MASK, 4'hF, data,
             error, waits, t1);
    for (int i = 0; i < NUM_COUNTERS; i++) read(ch_addr(c, model.counter_offset[i]), s1[i], error);
    idle(7);
    transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_SNAPSHOT_MASK, 4'hF, data,
             error, waits, t2);
    for (int i = 0; i < NUM_COUNTERS; i++) read(ch_addr(c, model.counter_offset[i]), s2[i], error);
    idle(3);
    transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET),
             BMJ_CDE_CH_CMD_SNAPSHOT_MASK | BMJ_CDE_CH_CMD_CLEAR_MASK, 4'hF, data, error, waits,
             t3);
    for (int i = 0; i < NUM_COUNTERS; i++) read(ch_addr(c, model.counter_offset[i]), s3[i], error);
    idle(4);
    transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_SNAPSHOT_MASK, 4'hF, data,
             error, waits, t4);
    for (int i = 0; i < NUM_COUNTERS; i++) read(ch_addr(c, model.counter_offset[i]), s4[i], error);
    // CLEAR alone, then SNAPSHOT
    transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_CLEAR_MASK, 4'hF, data, error,
             waits, t5);
    idle(2);
    transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_SNAPSHOT_MASK, 4'hF, data,
             error, waits, t6);
    for (int i = 0; i < NUM_COUNTERS; i++) read(ch_addr(c, model.counter_offset[i]), s5[i], error);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      check(longint'(s2[i] - s1[i]) == longint'(k[i]) * (t2 - t1), $sformatf(
            "counter %0d: snapshot difference %0d over %0d clocks", i, s2[i] - s1[i], t2 - t1));
      check(longint'(s3[i] - s2[i]) == longint'(k[i]) * (t3 - t2), $sformatf(
            "counter %0d: snapshot with CLEAR %0d", i, s3[i] - s2[i]));
      check(longint'(s4[i]) == longint'(k[i]) * (t4 - t3), $sformatf(
            "counter %0d: after CLEAR %0d over %0d clocks", i, s4[i], t4 - t3));
      check(longint'(s5[i]) == longint'(k[i]) * (t6 - t5), $sformatf(
            "counter %0d: after CLEAR alone %0d over %0d clocks", i, s5[i], t6 - t5));
    end
    evt_mode[c] = EVT_RANDOM;
  endtask

  // Interrupt status, enable and the clear-versus-event rule
  task automatic test_irq();
    logic [31:0] data;
    bit error;
    int c;
    foreach (evt_mode[i]) evt_mode[i] = EVT_OFF;
    idle(2);
    write(BMJ_CDE_IRQ_STATUS_OFFSET, 32'hFFFF_FFFF, error);
    write(BMJ_CDE_IRQ_ENABLE_OFFSET, 32'hFFFF_FFFF, error);
    read(BMJ_CDE_IRQ_ENABLE_OFFSET, data, error);
    check(data == model.irq_mask, $sformatf("IRQ_ENABLE writable bits %08h", data));
    idle(1);
    check(vif.irq == 1'b0, "irq with no status");
    c = NC - 1;
    evt_constant = '0;
    evt_constant.fec_sats = 9'd1;
    evt_mode[c] = EVT_CONSTANT;
    idle(2);
    check(vif.irq == 1'b1, "irq not raised");
    // Clear in the clock of a new event: the bit stays set
    write(BMJ_CDE_IRQ_STATUS_OFFSET, 32'h1 << (8 * c + int'(BMJ_CDE_IRQ_EVT_FEC_SAT)), error);
    read(BMJ_CDE_IRQ_STATUS_OFFSET, data, error);
    check(data[8*c+int'(BMJ_CDE_IRQ_EVT_FEC_SAT)] == 1'b1, "status cleared against an event");
    evt_mode[c] = EVT_OFF;
    idle(1);
    write(BMJ_CDE_IRQ_STATUS_OFFSET, 32'h1 << (8 * c + int'(BMJ_CDE_IRQ_EVT_FEC_SAT)), error);
    read(BMJ_CDE_IRQ_STATUS_OFFSET, data, error);
    check(data == 0, $sformatf("status not cleared: %08h", data));
    check(vif.irq == 1'b0, "irq after clear");
    // Enable gates the line, status is set regardless
    write(BMJ_CDE_IRQ_ENABLE_OFFSET, 32'h0, error);
    evt_constant = '0;
    evt_constant.bank_swap = 1'b1;
    evt_mode[0] = EVT_CONSTANT;
    idle(2);
    evt_mode[0] = EVT_OFF;
    read(BMJ_CDE_IRQ_STATUS_OFFSET, data, error);
    check(data[int'(BMJ_CDE_IRQ_EVT_BANK_SWAP)] == 1'b1, "disabled event not recorded");
    check(vif.irq == 1'b0, "irq while disabled");
    write(BMJ_CDE_IRQ_ENABLE_OFFSET, 32'h1 << int'(BMJ_CDE_IRQ_EVT_BANK_SWAP), error);
    idle(1);
    check(vif.irq == 1'b1, "irq after enable");
    // Byte strobe on a clear: only the strobed byte clears
    write(BMJ_CDE_IRQ_STATUS_OFFSET, 32'hFFFF_FFFF, error, 4'h2);
    read(BMJ_CDE_IRQ_STATUS_OFFSET, data, error);
    check(data[int'(BMJ_CDE_IRQ_EVT_BANK_SWAP)] == 1'b1, "unstrobed clear took effect");
    write(BMJ_CDE_IRQ_STATUS_OFFSET, 32'hFFFF_FFFF, error, 4'h1);
    idle(1);
    check(vif.irq == 1'b0, "irq after strobed clear");
    // Events of a channel in reset are ignored
    set_reset_request(0, 1'b1);
    wait_in_reset(0, 1'b1);
    evt_constant = '1;
    evt_mode[0]  = EVT_CONSTANT;
    idle(3);
    evt_mode[0] = EVT_OFF;
    read(BMJ_CDE_IRQ_STATUS_OFFSET, data, error);
    check(data[7:0] == 0, "event in reset recorded");
    set_reset_request(0, 1'b0);
    wait_in_reset(0, 1'b0);
    foreach (evt_mode[i]) evt_mode[i] = EVT_RANDOM;
  endtask

  // APPLY clamps, MIMO_REINIT pulses, dispersion kept over a channel reset
  task automatic test_apply();
    logic [31:0] data;
    bit error;
    int values[5];
    values = '{DISP_MAX + 1, -DISP_MAX - 1, DISP_MAX, -DISP_MAX, 131071};
    for (int i = 0; i < 5; i++) begin
      write(ch_addr(0, BMJ_CDE_CH_DISP_OFFSET), 32'(values[i]), error);
      write(ch_addr(0, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_APPLY_MASK, error);
      idle(1);
    end
    check(int'($signed(vif.ch_disp[0])) == DISP_MAX, "clamped APPLY");
    write(ch_addr(0, BMJ_CDE_CH_DISP_OFFSET), 32'(-1234), error);
    write(ch_addr(0, BMJ_CDE_CH_CMD_OFFSET),
          BMJ_CDE_CH_CMD_APPLY_MASK | BMJ_CDE_CH_CMD_MIMO_REINIT_MASK, error);
    set_reset_request(0, 1'b1);
    wait_in_reset(0, 1'b1);
    set_reset_request(0, 1'b0);
    wait_in_reset(0, 1'b0);
    check(int'($signed(vif.ch_disp[0])) == -1234, "dispersion lost over channel reset");
    // Zero strobes issue nothing
    write(ch_addr(0, BMJ_CDE_CH_CMD_OFFSET), 32'h1F, error, 4'h0);
    check(!error, "empty command refused");
    write(ch_addr(0, BMJ_CDE_CH_CMD_OFFSET), 32'h1F, error, 4'hE);
  endtask

  // Estimator status against a stand-in estimator: BUSY, START_ERROR set,
  // clear and their meeting, event 7, results, and the channel reset rules
  task automatic test_estimator();
    logic [31:0] data;
    bit error;
    int waits;
    longint done;
    int guard;
    foreach (evt_mode[i]) evt_mode[i] = EVT_OFF;
    stat_mode = 0;
    idle(2);
    write(BMJ_CDE_IRQ_STATUS_OFFSET, 32'hFFFF_FFFF, error);
    for (int c = 0; c < NC; c++) begin
      logic [31:0] irq_bit_mask;
      irq_bit_mask   = 32'h1 << (8 * c + int'(BMJ_CDE_IRQ_EVT_SWEEP_DONE));
      est_emulate[c] = 1'b1;
      idle(1);
      write(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), BMJ_CDE_CH_EST_STATUS_START_ERROR_MASK,
            error);
      // First start is taken, the next transfer already reads BUSY
      write(ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_SWEEP_START_MASK, error);
      check(!error, "SWEEP_START refused");
      read(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), data, error);
      check(!error && data == BMJ_CDE_CH_EST_STATUS_BUSY_MASK, $sformatf(
            "ch%0d EST_STATUS after start %08h", c, data));
      // A second start while busy is refused by the estimator, and the
      // next transfer reads START_ERROR
      write(ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_SWEEP_START_MASK, error);
      check(!error, "second SWEEP_START got an error response");
      read(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), data, error);
      check(!error && data[BMJ_CDE_CH_EST_STATUS_START_ERROR_SHIFT], $sformatf(
            "ch%0d START_ERROR not set: %08h", c, data));
      // Writes of zero and to BUSY change nothing
      write(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), BMJ_CDE_CH_EST_STATUS_BUSY_MASK, error);
      check(!error, "EST_STATUS write refused");
      write(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), BMJ_CDE_CH_EST_STATUS_START_ERROR_MASK, error,
            4'hE);
      read(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), data, error);
      check(data[BMJ_CDE_CH_EST_STATUS_START_ERROR_SHIFT], "START_ERROR not sticky");
      write(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), BMJ_CDE_CH_EST_STATUS_START_ERROR_MASK,
            error);
      read(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), data, error);
      check(!data[BMJ_CDE_CH_EST_STATUS_START_ERROR_SHIFT], "START_ERROR not cleared");
      // Result, event 7 and BUSY falling
      guard = 0;
      do begin
        read(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), data, error);
        guard++;
      end while (data[BMJ_CDE_CH_EST_STATUS_BUSY_SHIFT] && guard < 100);
      check(guard < 100, "sweep never finished");
      read(BMJ_CDE_IRQ_STATUS_OFFSET, data, error);
      check((data & irq_bit_mask) != 0, $sformatf("ch%0d sweep event not recorded %08h", c, data));
      check((data & ~irq_bit_mask) == 0, $sformatf("other status bits set %08h", data));
      read(ch_addr(c, BMJ_CDE_CH_EST_DISP_OFFSET), data, error);
      check(!error && data == sign_extend(32'(est_result_disp[c]), DISP_W), "EST_DISP");
      read(ch_addr(c, BMJ_CDE_CH_EST_COST_OFFSET), data, error);
      check(!error && data == est_result_cost[c], "EST_COST");
      read(ch_addr(c, BMJ_CDE_CH_EST_FREQ_OFFSET), data, error);
      check(!error && data == sign_extend(32'(est_result_freq[c]), 16), "EST_FREQ");
      read(ch_addr(c, BMJ_CDE_CH_EST_CYCLES_OFFSET), data, error);
      check(!error && data == est_result_cycles[c], "EST_CYCLES");
      write(BMJ_CDE_IRQ_STATUS_OFFSET, irq_bit_mask, error);

      // Clear in the clock of a new error: the bit stays set. The error is
      // presented in the access phase only, so nothing sets it again later.
      fork
        write(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), BMJ_CDE_CH_EST_STATUS_START_ERROR_MASK,
              error);
        begin
          est_force_error[c] = 1'b1;
          idle(1);
          est_force_error[c] = 1'b0;
        end
      join
      idle(1);
      read(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), data, error);
      check(data[BMJ_CDE_CH_EST_STATUS_START_ERROR_SHIFT], "START_ERROR cleared against an error");
      write(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), BMJ_CDE_CH_EST_STATUS_START_ERROR_MASK,
            error);
      read(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), data, error);
      check(!data[BMJ_CDE_CH_EST_STATUS_START_ERROR_SHIFT], "START_ERROR not cleared after meet");
      // A refused start was kept, so set the error again for the reset check
      est_force_error[c] = 1'b1;
      idle(1);
      est_force_error[c] = 1'b0;

      // Channel reset keeps START_ERROR and ignores errors and commands
      set_reset_request(c, 1'b1);
      wait_in_reset(c, 1'b1);
      write(ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_SWEEP_START_MASK, error);
      check(error, "SWEEP_START in reset accepted");
      check(vif.ch_sweep_start[c] == 1'b0, "SWEEP_START in reset issued");
      write(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), BMJ_CDE_CH_EST_STATUS_START_ERROR_MASK,
            error);
      check(error, "START_ERROR clear in reset accepted");
      set_reset_request(c, 1'b0);
      wait_in_reset(c, 1'b0);
      read(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), data, error);
      check(!error && data == BMJ_CDE_CH_EST_STATUS_START_ERROR_MASK, $sformatf(
            "EST_STATUS after channel reset %08h", data));
      write(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), BMJ_CDE_CH_EST_STATUS_START_ERROR_MASK,
            error);
      set_reset_request(c, 1'b1);
      wait_in_reset(c, 1'b1);
      est_force_error[c] = 1'b1;
      est_force_done[c]  = 1'b1;
      idle(3);
      est_force_error[c] = 1'b0;
      est_force_done[c]  = 1'b0;
      set_reset_request(c, 1'b0);
      wait_in_reset(c, 1'b0);
      read(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), data, error);
      check(!error && data == 0, $sformatf("error during channel reset recorded %08h", data));
      read(BMJ_CDE_IRQ_STATUS_OFFSET, data, error);
      check((data & irq_bit_mask) == 0, "sweep event during channel reset recorded");
      est_emulate[c] = 1'b0;
    end

    // rst_n clears START_ERROR
    est_emulate[0] = 1'b1;
    est_force_error[0] = 1'b1;
    idle(2);
    est_force_error[0] = 1'b0;
    idle(1);
    read(ch_addr(0, BMJ_CDE_CH_EST_STATUS_OFFSET), data, error);
    check(data[BMJ_CDE_CH_EST_STATUS_START_ERROR_SHIFT], "START_ERROR not set for reset test");
    est_emulate[0] = 1'b0;
    global_reset(3);
    idle(1);
    read(ch_addr(0, BMJ_CDE_CH_EST_STATUS_OFFSET), data, error);
    check(!error && data == 0, $sformatf("EST_STATUS after rst_n %08h", data));
    stat_mode = 1;
    foreach (evt_mode[i]) evt_mode[i] = EVT_RANDOM;
  endtask

  // Saturation counts of the estimator's transforms: EST_OVF and the two
  // EST_STATUS bits follow the result of the last sweep, hold while the next
  // sweep runs and through a channel reset, and ignore writes
  task automatic test_estimator_saturation();
    logic [15:0] fft_counts[5] = '{16'd1, 16'd0, 16'hFFFF, 16'd0, 16'd0};
    logic [15:0] ifft_counts[5] = '{16'd0, 16'd12600, 16'h8001, 16'd0, 16'd0};
    logic [31:0] data;
    logic [31:0] want_ovf;
    logic [31:0] want_bits;
    bit error;
    int guard;
    foreach (evt_mode[i]) evt_mode[i] = EVT_OFF;
    stat_mode = 0;
    idle(2);
    for (int c = 0; c < NC; c++) begin
      est_emulate[c] = 1'b1;
      idle(1);
      write(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), BMJ_CDE_CH_EST_STATUS_START_ERROR_MASK,
            error);
      want_ovf  = '0;
      want_bits = '0;
      for (int sweep = 0; sweep < 5; sweep++) begin
        logic [15:0] fft_count;
        logic [15:0] ifft_count;
        fft_count = (sweep == 3) ? 16'(rng.word()) : fft_counts[sweep];
        ifft_count = (sweep == 3) ? 16'(rng.word()) : ifft_counts[sweep];
        est_next_fft_ovf[c] = fft_count;
        est_next_ifft_ovf[c] = ifft_count;
        write(ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_SWEEP_START_MASK, error);
        check(!error, "SWEEP_START refused");
        // The last result stays readable while the sweep runs
        read(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), data, error);
        check(!error && data == (BMJ_CDE_CH_EST_STATUS_BUSY_MASK | want_bits), $sformatf(
              "ch%0d sweep %0d EST_STATUS while busy %08h", c, sweep, data));
        read(ch_addr(c, BMJ_CDE_CH_EST_OVF_OFFSET), data, error);
        check(!error && data == want_ovf, $sformatf(
              "ch%0d sweep %0d EST_OVF while busy %08h, expected %08h", c, sweep, data, want_ovf));
        guard = 0;
        do begin
          read(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), data, error);
          guard++;
        end while (data[BMJ_CDE_CH_EST_STATUS_BUSY_SHIFT] && guard < 100);
        check(guard < 100, "sweep never finished");

        want_ovf = (32'(fft_count) << BMJ_CDE_CH_EST_OVF_FFT_SHIFT)
            | (32'(ifft_count) << BMJ_CDE_CH_EST_OVF_IFFT_SHIFT);
        want_bits = (32'(fft_count != 0) << BMJ_CDE_CH_EST_STATUS_FFT_OVF_SHIFT)
            | (32'(ifft_count != 0) << BMJ_CDE_CH_EST_STATUS_IFFT_OVF_SHIFT);
        check(!error && data == want_bits, $sformatf(
              "ch%0d sweep %0d EST_STATUS %08h, expected %08h", c, sweep, data, want_bits));
        read(ch_addr(c, BMJ_CDE_CH_EST_OVF_OFFSET), data, error);
        check(!error && data == want_ovf, $sformatf(
              "ch%0d sweep %0d EST_OVF %08h, expected %08h", c, sweep, data, want_ovf));
        check(field(data, BMJ_CDE_CH_EST_OVF_FFT_SHIFT, BMJ_CDE_CH_EST_OVF_FFT_MASK
              ) == 32'(fft_count), "EST_OVF.FFT field");
        check(field(data, BMJ_CDE_CH_EST_OVF_IFFT_SHIFT, BMJ_CDE_CH_EST_OVF_IFFT_MASK
              ) == 32'(ifft_count), "EST_OVF.IFFT field");

        // Writes of ones leave both bits and the counts, and EST_OVF is read only
        write(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), 32'hFFFF_FFFF, error);
        check(!error, "EST_STATUS write of ones refused");
        read(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), data, error);
        check(!error && data == want_bits, $sformatf(
              "ch%0d EST_STATUS after a write of ones %08h", c, data));
        write(ch_addr(c, BMJ_CDE_CH_EST_OVF_OFFSET), 32'h0, error);
        check(error, "EST_OVF write accepted");
        read(ch_addr(c, BMJ_CDE_CH_EST_OVF_OFFSET), data, error);
        check(!error && data == want_ovf, "EST_OVF changed by a write");
      end

      // Refused in reset, kept through it
      est_next_fft_ovf[c]  = 16'd7;
      est_next_ifft_ovf[c] = 16'd9;
      write(ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_SWEEP_START_MASK, error);
      guard = 0;
      do begin
        read(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), data, error);
        guard++;
      end while (data[BMJ_CDE_CH_EST_STATUS_BUSY_SHIFT] && guard < 100);
      set_reset_request(c, 1'b1);
      wait_in_reset(c, 1'b1);
      read(ch_addr(c, BMJ_CDE_CH_EST_OVF_OFFSET), data, error);
      check(error, "EST_OVF read in reset accepted");
      set_reset_request(c, 1'b0);
      wait_in_reset(c, 1'b0);
      read(ch_addr(c, BMJ_CDE_CH_EST_OVF_OFFSET), data, error);
      check(!error && data == 32'h0009_0007, $sformatf("EST_OVF after channel reset %08h", data));
      read(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), data, error);
      check(
          !error && data == (BMJ_CDE_CH_EST_STATUS_FFT_OVF_MASK
                               | BMJ_CDE_CH_EST_STATUS_IFFT_OVF_MASK),
          $sformatf("EST_STATUS saturation bits after channel reset %08h", data));
      est_next_fft_ovf[c] = '0;
      est_next_ifft_ovf[c] = '0;
      est_emulate[c] = 1'b0;
    end
    stat_mode = 1;
    foreach (evt_mode[i]) evt_mode[i] = EVT_RANDOM;
  endtask

  // Counter saturation from a preloaded count. The testbench forces every
  // counter of the channel near full, then full-rate events run past the top.
  task automatic test_saturation_preload();
    logic [31:0] data;
    bit error;
    ch_evt_t full;
    full = full_event();
    foreach (evt_mode[c]) evt_mode[c] = EVT_OFF;
    idle(2);
    for (int c = 0; c < NC; c++) begin
      preload_channel = c;
      preload_value   = 32'hFFFF_FFFC;
      preload_request = 1'b1;
      idle(1);
      preload_request = 1'b0;
      for (int i = 0; i < NUM_COUNTERS; i++) model.count[c][i] = 64'hFFFF_FFFC;
      idle(1);
    end
    foreach (evt_mode[c]) evt_mode[c] = EVT_FULL;
    idle(6);
    foreach (evt_mode[c]) evt_mode[c] = EVT_OFF;
    idle(2);
    for (int c = 0; c < NC; c++) begin
      write(ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_SNAPSHOT_MASK, error);
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        read(ch_addr(c, model.counter_offset[i]), data, error);
        check(!error && data == 32'hFFFF_FFFF, $sformatf(
              "ch%0d counter %0d not saturated: %08h", c, i, data));
      end
    end
    // Still full after more events, and CLEAR restarts from the event of its clock
    foreach (evt_mode[c]) evt_mode[c] = EVT_FULL;
    idle(3);
    for (int c = 0; c < NC; c++) begin
      write(ch_addr(c, BMJ_CDE_CH_CMD_OFFSET),
            BMJ_CDE_CH_CMD_SNAPSHOT_MASK | BMJ_CDE_CH_CMD_CLEAR_MASK, error);
      read(ch_addr(c, BMJ_CDE_CH_FEC_SATS_OFFSET), data, error);
      check(data == 32'hFFFF_FFFF, "saturated counter moved");
    end
    foreach (evt_mode[c]) evt_mode[c] = EVT_OFF;
    idle(2);
    for (int c = 0; c < NC; c++) begin
      write(ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_SNAPSHOT_MASK, error);
      read(ch_addr(c, BMJ_CDE_CH_BANK_SWAPS_OFFSET), data, error);
      check(data != 32'hFFFF_FFFF && data > 0, $sformatf("counter after CLEAR %08h", data));
    end
    foreach (evt_mode[c]) evt_mode[c] = EVT_RANDOM;
  endtask

  // Event burst at the largest count per clock, long enough to saturate
  // FEC_SATS from zero when the run asks for 2^32 / 511 clocks
  task automatic test_saturation_burst();
    logic [31:0] data;
    bit error;
    longint clocks;
    ch_evt_t full;
    full = full_event();
    foreach (evt_mode[c]) evt_mode[c] = EVT_OFF;
    idle(1);
    for (int c = 0; c < NC; c++) begin
      write(ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_CLEAR_MASK, error);
    end
    // The monitor pauses, and the model takes the burst in one step
    idle(2);
    monitor_on = 1'b0;
    stat_mode  = 0;
    foreach (evt_mode[c]) evt_mode[c] = EVT_FULL;
    clocks = burst_clocks;
    idle(int'(clocks));
    stat_mode = 1;
    foreach (evt_mode[c]) evt_mode[c] = EVT_OFF;
    idle(2);
    for (int c = 0; c < NC; c++) model.add_events(c, full, clocks);
    model.irq_status  = model.irq_status | model.irq_mask;
    model.irq2_status = model.irq2_status | model.irq2_mask;
    foreach (model.est_error[c]) model.est_error[c] = 1'b1;
    monitor_on = 1'b1;
    idle(1);
    for (int c = 0; c < NC; c++) begin
      write(ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_SNAPSHOT_MASK, error);
      read(ch_addr(c, BMJ_CDE_CH_FEC_SATS_OFFSET), data, error);
      check(data == 32'hFFFF_FFFF || longint'(clocks) * 511 < 64'hFFFF_FFFF, $sformatf(
            "FEC_SATS after burst %08h", data));
      if (c == 0) $display("event burst: %0d clocks, FEC_SATS at %08h", clocks, data);
      read(ch_addr(c, BMJ_CDE_CH_WORDS_INVALID_OFFSET), data, error);
      check(longint'(data) == clocks, "WORDS_INVALID after burst");
      read(ch_addr(c, BMJ_CDE_CH_DBP_SATS_OFFSET), data, error);
      check(longint'(data) == clocks, "DBP_SATS after burst");
    end
    foreach (evt_mode[c]) evt_mode[c] = EVT_RANDOM;
  endtask

  // ----------------------------------------------------------------------------
  // Random sequence
  // ----------------------------------------------------------------------------
  task automatic random_sequence(int operations);
    logic [31:0] data;
    bit error;
    int waits;
    longint done;
    for (int op = 0; op < operations; op++) begin
      int choice;
      int c;
      logic [11:0] addr;
      choice = rng.below(100);
      c = rng.below(NC);
      if (rng.chance(20)) idle(rng.below(6));
      if (rng.chance(3)) evt_percent = rng.below(60);
      if (choice < 30) begin
        addr = 12'((rng.below(NC + 1) << 8) + (rng.below(58) << 2));
        transfer(1'b0, addr, '0, '0, data, error, waits, done);
      end else if (choice < 50) begin
        if (rng.chance(60)) addr = ch_addr(c, 32'(rng.below(15) << 2) + 32'h8);
        else if (rng.chance(50))
          addr = ch_addr(c, BMJ_CDE_CH_DBP_CTRL_OFFSET + 32'(rng.below(7) << 2));
        else addr = ch_addr(c, BMJ_CDE_CH_PILOT_CTRL_OFFSET + 32'(rng.below(13) << 2));
        transfer(1'b1, addr, rng.word(), 4'(rng.word()), data, error, waits, done);
      end else if (choice < 72) begin
        logic [31:0] bits;
        bits = rng.word() & 32'h3F;
        if (rng.chance(50)) bits = BMJ_CDE_CH_CMD_COMMIT_MASK;
        transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), bits, rng.chance(90
                 ) ? 4'hF : 4'(rng.word()), data, error, waits, done);
        if (!error) check(waits <= BLOCK_CLOCKS, "COMMIT wait too long");
      end else if (choice < 80) begin
        transfer(1'b0, ch_addr(c, model.counter_offset[rng.below(NUM_COUNTERS)]), '0, '0, data,
                 error, waits, done);
      end else if (choice < 84) begin
        transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CTRL_OFFSET), 32'(rng.chance(30)), 4'(rng.word()),
                 data, error, waits, done);
      end else if (choice < 88) begin
        set_reset_request(c, !reset_request[c]);
      end else if (choice < 93) begin
        addr = 12'((rng.below(16) << 8) + (rng.below(64) << 2));
        transfer(rng.chance(50), addr, rng.word(), 4'(rng.word()), data, error, waits, done);
      end else if (choice < 96) begin
        transfer(1'b1, BMJ_CDE_IRQ_STATUS_OFFSET + 32'(rng.below(5) << 2), rng.word(),
                 4'(rng.word()), data, error, waits, done);
      end else if (choice < 99) begin
        transfer(1'b1, ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), rng.word(), 4'(rng.word()), data,
                 error, waits, done);
      end else begin
        // Global reset in the middle of a transfer
        fork
          transfer(rng.chance(50), 12'(rng.word()), rng.word(), 4'(rng.word()), data, error, waits,
                   done);
          begin
            #1;
            vif.rst_n = 1'b0;
            for (int ch = 0; ch < NC; ch++) vif.ch_in_reset[ch] = 1'b1;
            idle(1 + rng.below(3));
            vif.rst_n = 1'b1;
          end
        join
      end
    end
    foreach (reset_request[ch]) reset_request[ch] = 1'b0;
    idle(4);
  endtask
endclass
