// ============================================================================
// bmj_regs_tb_tests_meet.svh
// Directed tests of requests that meet
// ============================================================================

class tb_meet_tests extends tb_tests;

  int meet_checks;

  function new(virtual bmj_regs_tb_if #(.NUM_CHANNELS(NC)) vif, longint unsigned seed);
    super.new(vif, seed);
    meet_checks = 0;
  endfunction

  function void meet_check(bit condition, string message);
    meet_checks++;
    check(condition, message);
  endfunction

  function int clamp_disp(int value);
    if (value > DISP_MAX) return DISP_MAX;
    if (value < -DISP_MAX) return -DISP_MAX;
    return value;
  endfunction

  // ----------------------------------------------------------------------------
  // Zero strobes on every word address and off the word grid
  // ----------------------------------------------------------------------------
  task automatic test_zero_strobe_writes();
    logic [31:0] data;
    logic [31:0] previous[NC+1][64];
    bit error;
    int refused;
    foreach (evt_mode[c]) evt_mode[c] = EVT_OFF;
    idle(2);

    // Known, non-reset contents in the writable registers first
    write(BMJ_CDE_SCRATCH_OFFSET, 32'h5EED_0001, error);
    write(BMJ_CDE_IRQ_ENABLE_OFFSET, 32'hFFFF_FFFF, error);
    for (int c = 0; c < NC; c++) begin
      write(ch_addr(c, BMJ_CDE_CH_DISP_OFFSET), 32'(1000 + c), error);
      for (int r = 0; r < NUM_SHADOWS; r++) begin
        write(ch_addr(c, model.shadow_offset[r]), rng.word(), error);
      end
    end

    for (int page = 0; page <= NC; page++) begin
      for (int word = 0; word < 64; word++) begin
        kind_e kind;
        logic [31:0] access;
        int c;
        int index;
        model.decode(12'(page * 256 + word * 4), kind, access, c, index);
        previous[page][word] = '0;
        if (kind != K_NONE && access != BMJ_CDE_ACCESS_WO) begin
          read(12'(page * 256 + word * 4), previous[page][word], error);
        end
      end
    end

    // Refused exactly where the address is unmapped or read only
    refused = 0;
    for (int a = 0; a < 4096; a += 4) begin
      kind_e kind;
      logic [31:0] access;
      int c;
      int index;
      model.decode(12'(a), kind, access, c, index);
      write(12'(a), rng.word() | 32'h1, error, 4'h0);
      meet_check(error == (kind == K_NONE || access == BMJ_CDE_ACCESS_RO), $sformatf(
                 "zero-strobe write %03h: pslverr %0b", a, error));
      if (error) refused++;
      if (kind == K_CMD) begin
        meet_check(vif.ch_apply == '0 && vif.ch_mimo_reinit == '0 && vif.ch_sweep_start == '0,
                   $sformatf("zero-strobe CMD write %03h issued a command", a));
      end
    end
    for (int i = 0; i < 32; i++) begin
      logic [11:0] addr;
      addr = 12'(rng.word());
      if (addr[1:0] == 0) addr[1:0] = 2'(1 + rng.below(3));
      write(addr, rng.word(), error, 4'h0);
      meet_check(error, $sformatf("zero-strobe write off the word grid %03h accepted", addr));
    end

    // Nothing changed
    for (int page = 0; page <= NC; page++) begin
      for (int word = 0; word < 64; word++) begin
        kind_e kind;
        logic [31:0] access;
        int c;
        int index;
        model.decode(12'(page * 256 + word * 4), kind, access, c, index);
        if (kind == K_NONE || access == BMJ_CDE_ACCESS_WO) continue;
        // Live status follows the random stand-in, so only stored registers compare
        if (access == BMJ_CDE_ACCESS_RO && kind != K_COUNTER && kind != K_ID && kind != K_VERSION
            && kind != K_BUILD && kind != K_DISP_MAX && kind != K_LATENCY) begin
          continue;
        end
        if (kind == K_EST_STATUS) continue;
        read(12'(page * 256 + word * 4), data, error);
        meet_check(!error && data == previous[page][word], $sformatf(
                   "zero-strobe write changed %03h: %08h, was %08h",
                   page * 256 + word * 4,
                   data,
                   previous[page][word]
                   ));
      end
    end
    $display("zero-strobe writes: %0d of 1024 word addresses refused", refused);
    write(BMJ_CDE_IRQ_ENABLE_OFFSET, 32'h0, error);
    foreach (evt_mode[c]) evt_mode[c] = EVT_RANDOM;
  endtask

  // ----------------------------------------------------------------------------
  // Commands completing in the last clock before the channel enters reset
  // ----------------------------------------------------------------------------
  task automatic test_command_before_reset();
    logic [31:0] ops[5];
    logic [31:0] data;
    bit error;
    int waits;
    longint done;
    ops = '{
        BMJ_CDE_CH_CMD_APPLY_MASK,
        BMJ_CDE_CH_CMD_MIMO_REINIT_MASK,
        BMJ_CDE_CH_CMD_SWEEP_START_MASK,
        BMJ_CDE_CH_CMD_SNAPSHOT_MASK | BMJ_CDE_CH_CMD_CLEAR_MASK,
        BMJ_CDE_CH_CMD_APPLY_MASK
        |
        BMJ_CDE_CH_CMD_COMMIT_MASK
        |
        BMJ_CDE_CH_CMD_MIMO_REINIT_MASK
        |
        BMJ_CDE_CH_CMD_SWEEP_START_MASK
    };
    foreach (evt_mode[c]) evt_mode[c] = EVT_OFF;
    idle(2);
    for (int c = 0; c < NC; c++) begin
      for (int op = 0; op < 5; op++) begin
        int value;
        int kept;
        logic [15:0] scale;
        bit apply;
        bit commit;
        value = (op == 0) ? DISP_MAX + 1 + rng.below(1000) : rng.below(2 * DISP_MAX) - DISP_MAX;
        scale = 16'(rng.word());
        if (scale == vif.ch_cfg[c].fec_scale) scale = ~scale;
        apply  = ops[op][BMJ_CDE_CH_CMD_APPLY_SHIFT];
        commit = ops[op][BMJ_CDE_CH_CMD_COMMIT_SHIFT];
        kept   = int'($signed(vif.ch_disp[c]));
        write(ch_addr(c, BMJ_CDE_CH_DISP_OFFSET), 32'(value), error);
        write(ch_addr(c, BMJ_CDE_CH_FEC_SCALE_OFFSET), 32'(scale), error);

        // The reset request lands at the edge that ends the access phase
        fork
          transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), ops[op], 4'hF, data, error, waits,
                   done);
          begin
            idle(1);
            set_reset_request(c, 1'b1);
          end
        join
        meet_check(!error && waits == 0, $sformatf(
                   "ch%0d command %02h in the last clock before reset: pslverr %0b waits %0d",
                   c,
                   ops[op],
                   error,
                   waits
                   ));

        // First clock in reset: the pulses of the command are out
        meet_check(vif.ch_in_reset[c] == 1'b1, "channel not in reset after the command");
        meet_check(vif.ch_apply[c] == apply, $sformatf(
                   "ch%0d apply %0b in the first reset clock", c, vif.ch_apply[c]));
        meet_check(vif.ch_mimo_reinit[c] == ops[op][BMJ_CDE_CH_CMD_MIMO_REINIT_SHIFT], $sformatf(
                   "ch%0d mimo_reinit %0b in the first reset clock", c, vif.ch_mimo_reinit[c]));
        meet_check(vif.ch_sweep_start[c] == ops[op][BMJ_CDE_CH_CMD_SWEEP_START_SHIFT], $sformatf(
                   "ch%0d sweep_start %0b in the first reset clock", c, vif.ch_sweep_start[c]));
        if (apply) kept = clamp_disp(value);
        meet_check(
            int'($signed(vif.ch_disp[c])) == kept, $sformatf(
            "ch%0d disp %0d after the command, expected %0d", c, int'($signed(vif.ch_disp[c])), kept
            ));
        idle(1);
        meet_check(
            vif.ch_apply[c] == 1'b0 && vif.ch_mimo_reinit[c] == 1'b0
                   && vif.ch_sweep_start[c] == 1'b0,
            "command pulse longer than one clock");

        // Kept through the reset, and the COMMIT went live on entry
        idle(3);
        set_reset_request(c, 1'b0);
        wait_in_reset(c, 1'b0);
        read(ch_addr(c, BMJ_CDE_CH_STATUS_OFFSET), data, error);
        meet_check(!error && !data[BMJ_CDE_CH_STATUS_COMMIT_PENDING_SHIFT],
                   "COMMIT_PENDING after a command before reset");
        meet_check(
            int'($signed(vif.ch_disp[c])) == kept, $sformatf(
            "ch%0d disp %0d after release, expected %0d", c, int'($signed(vif.ch_disp[c])), kept));
        if (commit) begin
          meet_check(vif.ch_cfg[c].fec_scale == scale, $sformatf(
                     "ch%0d COMMIT before reset not live: %04h, expected %04h",
                     c,
                     vif.ch_cfg[c].fec_scale,
                     scale
                     ));
        end
        if (ops[op][BMJ_CDE_CH_CMD_SNAPSHOT_SHIFT]) begin
          for (int i = 0; i < NUM_COUNTERS; i++) begin
            read(ch_addr(c, model.counter_offset[i]), data, error);
            meet_check(!error && data == 0, $sformatf(
                       "ch%0d snapshot %0d kept over the reset: %08h", c, i, data));
          end
        end
        write(ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_COMMIT_MASK, error);
        idle(2 * period + 2);
      end
    end
    foreach (evt_mode[c]) evt_mode[c] = EVT_RANDOM;
  endtask

  // ----------------------------------------------------------------------------
  // Write one to clear against events of every bit
  // ----------------------------------------------------------------------------
  // Events are presented in one clock only: the setup phase of the write
  // (cleared by it), its access phase (kept) or the clock after (kept). The
  // agents drive an event mode from the edge after it is set.
  task automatic irq_clear_against(int event_clock, output logic [31:0] status);
    bit error;
    if (event_clock == 0) begin
      foreach (evt_mode[c]) evt_mode[c] = EVT_FULL;
      idle(1);
    end
    fork
      write(BMJ_CDE_IRQ_STATUS_OFFSET, 32'hFFFF_FFFF, error);
      begin
        if (event_clock > 0) begin
          idle(event_clock - 1);
          foreach (evt_mode[c]) evt_mode[c] = EVT_FULL;
          idle(1);
        end
        foreach (evt_mode[c]) evt_mode[c] = EVT_OFF;
      end
    join
    idle(2);
    read(BMJ_CDE_IRQ_STATUS_OFFSET, status, error);
  endtask

  task automatic test_irq_clear_meets_events();
    logic [31:0] status;
    bit error;
    foreach (evt_mode[c]) evt_mode[c] = EVT_OFF;
    idle(2);
    write(BMJ_CDE_IRQ_STATUS_OFFSET, 32'hFFFF_FFFF, error);
    write(BMJ_CDE_IRQ_ENABLE_OFFSET, 32'hFFFF_FFFF, error);

    irq_clear_against(0, status);
    meet_check(status == 0, $sformatf("events of the setup phase survived the clear: %08h", status
               ));
    meet_check(vif.irq == 1'b0, "irq after events cleared in the setup phase");
    irq_clear_against(1, status);
    meet_check(status == model.irq_mask, $sformatf(
               "clear in the clock of every event: %08h, expected %08h", status, model.irq_mask));
    meet_check(vif.irq == 1'b1, "irq low after the clear met every event");
    write(BMJ_CDE_IRQ_STATUS_OFFSET, 32'hFFFF_FFFF, error);
    read(BMJ_CDE_IRQ_STATUS_OFFSET, status, error);
    meet_check(status == 0, $sformatf("status not cleared after the meet: %08h", status));
    irq_clear_against(2, status);
    meet_check(status == model.irq_mask, $sformatf("events after the clear lost: %08h", status));

    write(BMJ_CDE_IRQ_STATUS_OFFSET, 32'hFFFF_FFFF, error);
    write(BMJ_CDE_IRQ_ENABLE_OFFSET, 32'h0, error);
    for (int c = 0; c < NC; c++) begin
      write(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), BMJ_CDE_CH_EST_STATUS_START_ERROR_MASK,
            error);
    end
    foreach (evt_mode[c]) evt_mode[c] = EVT_RANDOM;
  endtask

  // ----------------------------------------------------------------------------
  // APPLY and COMMIT of a new band edge in one write
  // ----------------------------------------------------------------------------
  task automatic test_apply_with_commit();
    logic [31:0] data;
    bit error;
    int c;
    c = NC - 1;
    for (int start = 0; start < period; start++) begin
      logic [9:0] old_edge;
      logic [9:0] new_edge;
      int guard;
      old_edge = vif.ch_cfg[c].cd_edge;
      new_edge = 10'(rng.word());
      if (new_edge == old_edge) new_edge = ~old_edge;
      write(ch_addr(c, BMJ_CDE_CH_CD_BAND_OFFSET), 32'(new_edge), error);
      wait_phase(c, start);

      // The APPLY reaches the generator before the set goes live
      write(ch_addr(c, BMJ_CDE_CH_CMD_OFFSET),
            BMJ_CDE_CH_CMD_APPLY_MASK | BMJ_CDE_CH_CMD_COMMIT_MASK, error);
      meet_check(!error && vif.ch_apply[c] == 1'b1, "APPLY with COMMIT not issued");
      meet_check(vif.ch_cfg[c].cd_edge == old_edge, $sformatf(
                 "phase %0d: APPLY with COMMIT sees edge %0d, expected the active %0d",
                 start,
                 vif.ch_cfg[c].cd_edge,
                 old_edge
                 ));

      // Once COMMIT_PENDING reads low, an APPLY sees the new edge
      guard = 0;
      do begin
        read(ch_addr(c, BMJ_CDE_CH_STATUS_OFFSET), data, error);
        guard++;
      end while (data[BMJ_CDE_CH_STATUS_COMMIT_PENDING_SHIFT] && guard < 20);
      meet_check(guard < 20, "COMMIT_PENDING never fell");
      write(ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_APPLY_MASK, error);
      meet_check(vif.ch_apply[c] == 1'b1 && vif.ch_cfg[c].cd_edge == new_edge, $sformatf(
                 "phase %0d: APPLY after the commit sees edge %0d, expected %0d",
                 start,
                 vif.ch_cfg[c].cd_edge,
                 new_edge
                 ));
    end
  endtask

  // ----------------------------------------------------------------------------
  // Transfers held while rst_n asserts
  // ----------------------------------------------------------------------------
  // The channels are still in reset in the first clock after the block's own
  // release, so a command completing there is refused
  task automatic test_transfer_across_global_reset();
    logic [31:0] data;
    bit error;
    int waits;
    longint done;
    int c;
    c = 0;
    foreach (evt_mode[i]) evt_mode[i] = EVT_OFF;
    idle(2);

    // A COMMIT held behind a pending set when rst_n asserts
    if (period > 1) begin
      write(ch_addr(c, BMJ_CDE_CH_FEC_SCALE_OFFSET), 32'h0000_0BC1, error);
      wait_phase(c, period - 2);
      write(ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_COMMIT_MASK, error);
      fork
        transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_COMMIT_MASK, 4'hF, data,
                 error, waits, done);
        begin
          idle(1);
          #1;
          vif.rst_n = 1'b0;
          for (int ch = 0; ch < NC; ch++) vif.ch_in_reset[ch] = 1'b1;
          idle(3);
          vif.rst_n = 1'b1;
        end
      join
      meet_check(error && waits >= 3, $sformatf(
                 "COMMIT held over rst_n: pslverr %0b waits %0d", error, waits));
      meet_check(vif.ch_cfg[c] == bmj_pkg::cfg_reset($clog2(FFT_POINTS)),
                 "configuration after rst_n under a held COMMIT");
      idle(2);
      read(ch_addr(c, BMJ_CDE_CH_STATUS_OFFSET), data, error);
      meet_check(!error && !data[BMJ_CDE_CH_STATUS_COMMIT_PENDING_SHIFT],
                 "COMMIT_PENDING after rst_n under a held COMMIT");
      read(ch_addr(c, BMJ_CDE_CH_FEC_SCALE_OFFSET), data, error);
      meet_check(!error && data == BMJ_CDE_CH_FEC_SCALE_RESET, "FEC_SCALE after rst_n");
    end

    // Setup phase in reset, access phase in the first clock after it
    for (int op = 0; op < 3; op++) begin
      vif.rst_n = 1'b0;
      for (int ch = 0; ch < NC; ch++) vif.ch_in_reset[ch] = 1'b1;
      idle(3);
      fork
        case (op)
          0:
          transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_APPLY_MASK, 4'hF, data,
                   error, waits, done);
          1: transfer(1'b0, ch_addr(c, BMJ_CDE_CH_STATUS_OFFSET), '0, '0, data, error, waits, done);
          default:
          transfer(1'b0, ch_addr(c, BMJ_CDE_CH_FEC_SCALE_OFFSET), '0, '0, data, error, waits, done);
        endcase
        begin
          idle(1);
          vif.rst_n = 1'b1;
        end
      join
      meet_check(
          waits == 0 && error == (op < 2), $sformatf(
          "access %0d in the first clock after rst_n: pslverr %0b waits %0d", op, error, waits));
      meet_check(vif.ch_apply[c] == 1'b0, "APPLY issued to a channel still in reset");
      idle(4);
    end
    foreach (evt_mode[i]) evt_mode[i] = EVT_RANDOM;
  endtask

  // ----------------------------------------------------------------------------
  // SNAPSHOT and CLEAR against an event of every counter, on every channel
  // ----------------------------------------------------------------------------
  task automatic test_snapshot_every_counter();
    logic [31:0] data;
    bit error;
    int waits;
    longint cleared;
    longint taken;
    longint unsigned increment[NUM_COUNTERS];
    foreach (evt_mode[c]) evt_mode[c] = EVT_OFF;
    evt_constant = '0;
    evt_constant.bank_swap = 1'b1;
    evt_constant.fft_ovf = 1'b1;
    evt_constant.ifft_ovf = 1'b1;
    evt_constant.farrow_clamp = 1'b1;
    evt_constant.word_invalid = 1'b1;
    evt_constant.slips = 8'd7;
    evt_constant.fec_sats = 9'd300;
    evt_constant.dbp_sat = 1'b1;
    evt_constant.pilot_errors = 4'd5;
    evt_constant.pilot_losses = 2'd2;
    increment = '{1, 1, 1, 1, 1, 7, 300, 1, 5, 2};
    idle(2);
    for (int c = 0; c < NC; c++) begin
      evt_mode[c] = EVT_CONSTANT;
      idle(3);
      transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET),
               BMJ_CDE_CH_CMD_SNAPSHOT_MASK | BMJ_CDE_CH_CMD_CLEAR_MASK, 4'hF, data, error, waits,
               cleared);
      idle(1 + rng.below(9));
      transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_SNAPSHOT_MASK, 4'hF, data,
               error, waits, taken);
      evt_mode[c] = EVT_OFF;
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        read(ch_addr(c, model.counter_offset[i]), data, error);
        meet_check(
            !error && longint'(data) == longint'(increment[i]) * (taken - cleared), $sformatf(
            "ch%0d counter %0d: %0d over %0d clocks of events", c, i, data, taken - cleared));
      end
    end
    foreach (evt_mode[c]) evt_mode[c] = EVT_RANDOM;
  endtask

  // ----------------------------------------------------------------------------
  // Interrupt status and enable through a channel reset
  // ----------------------------------------------------------------------------
  task automatic test_irq_over_channel_reset();
    logic [31:0] status;
    logic [31:0] enable;
    logic [31:0] data;
    bit error;
    foreach (evt_mode[c]) evt_mode[c] = EVT_OFF;
    idle(2);
    write(BMJ_CDE_IRQ_STATUS_OFFSET, 32'hFFFF_FFFF, error);
    foreach (evt_mode[c]) evt_mode[c] = EVT_FULL;
    idle(2);
    foreach (evt_mode[c]) evt_mode[c] = EVT_OFF;
    idle(2);
    enable = rng.word() & model.irq_mask;
    write(BMJ_CDE_IRQ_ENABLE_OFFSET, enable, error);
    status = model.irq_mask;
    for (int c = 0; c < NC; c++) begin
      // Clear one byte of another channel, so the status is not all ones
      write(BMJ_CDE_IRQ_STATUS_OFFSET, 32'h1 << (8 * ((c + 1) % NC) + c), error);
      status = status & ~(32'h1 << (8 * ((c + 1) % NC) + c));
      set_reset_request(c, 1'b1);
      wait_in_reset(c, 1'b1);
      read(BMJ_CDE_IRQ_STATUS_OFFSET, data, error);
      meet_check(!error && data == status, $sformatf(
                 "IRQ_STATUS %08h while channel %0d is in reset, expected %08h", data, c, status));
      idle(4);
      set_reset_request(c, 1'b0);
      wait_in_reset(c, 1'b0);
      read(BMJ_CDE_IRQ_STATUS_OFFSET, data, error);
      meet_check(!error && data == status, $sformatf(
                 "IRQ_STATUS %08h after channel %0d reset, expected %08h", data, c, status));
      read(BMJ_CDE_IRQ_ENABLE_OFFSET, data, error);
      meet_check(!error && data == enable, $sformatf(
                 "IRQ_ENABLE %08h after channel %0d reset, expected %08h", data, c, enable));
      meet_check(vif.irq == ((status & enable) != 0), "irq after a channel reset");
    end
    write(BMJ_CDE_IRQ_STATUS_OFFSET, 32'hFFFF_FFFF, error);
    write(BMJ_CDE_IRQ_ENABLE_OFFSET, 32'h0, error);
    for (int c = 0; c < NC; c++) begin
      write(ch_addr(c, BMJ_CDE_CH_EST_STATUS_OFFSET), BMJ_CDE_CH_EST_STATUS_START_ERROR_MASK,
            error);
    end
    foreach (evt_mode[c]) evt_mode[c] = EVT_RANDOM;
  endtask
endclass
