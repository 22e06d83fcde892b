// ============================================================================
// bmj_regs_tb_tests_dbp.svh
// Backpropagation registers and second interrupt pair
// ============================================================================

class tb_dbp_tests extends tb_meet_tests;

  int dbp_checks;

  function new(virtual bmj_regs_tb_if #(.NUM_CHANNELS(NC)) vif, longint unsigned seed);
    super.new(vif, seed);
    dbp_checks = 0;
  endfunction

  function void dbp_check(bit condition, string message);
    dbp_checks++;
    check(condition, message);
  endfunction

  // Bit of channel c in either interrupt pair
  function logic [31:0] irq2_bit_mask(int c);
    return 32'h1 << (int'(BMJ_CDE_IRQ_CH_STRIDE) * c + int'(BMJ_CDE_IRQ2_EVT_DBP_SAT));
  endfunction

  function logic [31:0] irq2_all_mask();
    logic [31:0] mask;
    mask = '0;
    for (int c = 0; c < NC; c++) mask = mask | irq2_bit_mask(c);
    return mask;
  endfunction

  function ch_evt_t dbp_event();
    ch_evt_t evt;
    evt = '0;
    evt.dbp_sat = 1'b1;
    return evt;
  endfunction

  // Settings that the register reset values give
  function bmj_pkg::dbp_cfg_t dbp_reset_cfg();
    ch_cfg_t cfg;
    cfg = model.cfg_of_set(model.shadow_reset);
    return cfg.dbp;
  endfunction

  // ----------------------------------------------------------------------------
  // Reset values, read back and sign extension
  // ----------------------------------------------------------------------------
  task automatic check_dbp_reset(string when);
    logic [31:0] data;
    bit error;
    read(BMJ_CDE_IRQ2_STATUS_OFFSET, data, error);
    dbp_check(!error && data == BMJ_CDE_IRQ2_STATUS_RESET, $sformatf(
              "IRQ2_STATUS %08h %s", data, when));
    read(BMJ_CDE_IRQ2_ENABLE_OFFSET, data, error);
    dbp_check(!error && data == BMJ_CDE_IRQ2_ENABLE_RESET, $sformatf(
              "IRQ2_ENABLE %08h %s", data, when));
    for (int c = 0; c < NC; c++) begin
      for (int r = S_DBP_CTRL; r <= S_DBP_TAP8; r++) begin
        read(ch_addr(c, model.shadow_offset[r]), data, error);
        dbp_check(!error && data == model.shadow_reset[r], $sformatf(
                  "ch%0d %02h reads %08h %s", c, model.shadow_offset[r], data, when));
      end
      write(ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_SNAPSHOT_MASK, error);
      read(ch_addr(c, BMJ_CDE_CH_DBP_SATS_OFFSET), data, error);
      dbp_check(!error && data == BMJ_CDE_CH_DBP_SATS_RESET, $sformatf(
                "ch%0d DBP_SATS %08h %s", c, data, when));
      dbp_check(vif.ch_cfg[c].dbp == dbp_reset_cfg(), $sformatf(
                "ch%0d ch_cfg.dbp %h %s", c, vif.ch_cfg[c].dbp, when));
    end
  endtask

  task automatic test_dbp_registers();
    logic [31:0] data;
    bit error;
    foreach (evt_mode[c]) evt_mode[c] = EVT_OFF;
    global_reset(3);
    idle(2);
    check_dbp_reset("after rst_n");

    // Upper bits of the second pair read zero and ignore writes
    write(BMJ_CDE_IRQ2_ENABLE_OFFSET, 32'hFFFF_FFFF, error);
    read(BMJ_CDE_IRQ2_ENABLE_OFFSET, data, error);
    dbp_check(!error && data == model.irq2_mask, $sformatf("IRQ2_ENABLE writable bits %08h", data));
    write(BMJ_CDE_IRQ2_ENABLE_OFFSET, 32'h0, error);

    for (int c = 0; c < NC; c++) begin
      // XI is 18 bits, sign-extended on read, and every strobe merges
      write(ch_addr(c, BMJ_CDE_CH_DBP_XI_OFFSET), 32'h0002_0001, error);
      read(ch_addr(c, BMJ_CDE_CH_DBP_XI_OFFSET), data, error);
      dbp_check(!error && data == 32'hFFFE_0001, $sformatf("DBP_XI negative reads %08h", data));
      write(ch_addr(c, BMJ_CDE_CH_DBP_XI_OFFSET), 32'hFFF1_FFFF, error);
      read(ch_addr(c, BMJ_CDE_CH_DBP_XI_OFFSET), data, error);
      dbp_check(!error && data == 32'h0001_FFFF, $sformatf("DBP_XI positive reads %08h", data));
      write(ch_addr(c, BMJ_CDE_CH_DBP_XI_OFFSET), 32'h00FE_0000, error, 4'h4);
      read(ch_addr(c, BMJ_CDE_CH_DBP_XI_OFFSET), data, error);
      dbp_check(!error && data == 32'hFFFE_FFFF, $sformatf("DBP_XI byte 2 alone %08h", data));

      // Taps are 16 bits each, TAP8 alone in its word
      write(ch_addr(c, BMJ_CDE_CH_DBP_TAP8_OFFSET), 32'hFFFF_8001, error);
      read(ch_addr(c, BMJ_CDE_CH_DBP_TAP8_OFFSET), data, error);
      dbp_check(!error && data == 32'h0000_8001, $sformatf("DBP_TAP8 reads %08h", data));
      write(ch_addr(c, BMJ_CDE_CH_DBP_TAP45_OFFSET), 32'h8765_4321, error);
      write(ch_addr(c, BMJ_CDE_CH_DBP_TAP45_OFFSET), 32'hFFFF_FFFF, error, 4'h2);
      read(ch_addr(c, BMJ_CDE_CH_DBP_TAP45_OFFSET), data, error);
      dbp_check(!error && data == 32'h8765_FF21, $sformatf("DBP_TAP45 strobed %08h", data));
      write(ch_addr(c, BMJ_CDE_CH_DBP_CTRL_OFFSET), 32'hFFFF_FFFF, error);
      read(ch_addr(c, BMJ_CDE_CH_DBP_CTRL_OFFSET), data, error);
      dbp_check(!error && data == 32'h0000_0001, $sformatf("DBP_CTRL reads %08h", data));

      // Read only counter snapshot
      write(ch_addr(c, BMJ_CDE_CH_DBP_SATS_OFFSET), 32'h0, error);
      dbp_check(error, "DBP_SATS write accepted");
    end

    // Channel reset keeps them, and they stay writable in it
    for (int c = 0; c < NC; c++) begin
      logic [31:0] values[S_DBP_TAP8-S_DBP_CTRL+1];
      foreach (values[i]) begin
        values[i] = rng.word();
        write(ch_addr(c, model.shadow_offset[S_DBP_CTRL+i]), values[i], error);
      end
      set_reset_request(c, 1'b1);
      wait_in_reset(c, 1'b1);
      write(ch_addr(c, BMJ_CDE_CH_DBP_TAP23_OFFSET), 32'h1357_2468, error);
      dbp_check(!error, "DBP_TAP23 write in channel reset refused");
      values[S_DBP_TAP23-S_DBP_CTRL] = 32'h1357_2468;
      for (int r = S_DBP_CTRL; r <= S_DBP_TAP8; r++) begin
        read(ch_addr(c, model.shadow_offset[r]), data, error);
        dbp_check(!error, $sformatf("ch%0d %02h read in reset refused", c, model.shadow_offset[r]));
      end
      set_reset_request(c, 1'b0);
      wait_in_reset(c, 1'b0);
      for (int r = S_DBP_CTRL; r <= S_DBP_TAP8; r++) begin
        logic [31:0] want;
        want = values[r-S_DBP_CTRL] & model.shadow_wmask[r];
        if (r == S_DBP_XI) want = sign_extend(want, model.xi_width());
        read(ch_addr(c, model.shadow_offset[r]), data, error);
        dbp_check(!error && data == want, $sformatf(
                  "ch%0d %02h %08h after channel reset, expected %08h",
                  c,
                  model.shadow_offset[r],
                  data,
                  want
                  ));
      end
    end

    // rst_n returns every one of them to its reset value
    global_reset(3);
    idle(2);
    check_dbp_reset("after a second rst_n");
    foreach (evt_mode[c]) evt_mode[c] = EVT_RANDOM;
  endtask

  // ----------------------------------------------------------------------------
  // Shadows reach ch_cfg only at the boundary that applies the COMMIT
  // ----------------------------------------------------------------------------
  task automatic test_dbp_commit();
    logic [31:0] data;
    bit error;
    int waits;
    longint done;
    for (int c = 0; c < NC; c++) begin
      for (int start = 0; start < period; start++) begin
        bmj_pkg::dbp_cfg_t previous;
        bmj_pkg::dbp_cfg_t after;
        bmj_pkg::dbp_cfg_t seen;
        logic [31:0] later_xi;
        int changes;
        bit boundary;
        ch_cfg_t committed;
        idle(2 * period + 2);
        previous = vif.ch_cfg[c].dbp;
        for (int r = S_DBP_CTRL; r <= S_DBP_TAP8; r++) begin
          write(ch_addr(c, model.shadow_offset[r]), rng.word(), error);
        end
        idle(2 * period + 2);
        dbp_check(vif.ch_cfg[c].dbp == previous, $sformatf(
                  "ch%0d DBP shadows reached ch_cfg without COMMIT", c));

        // Expected set from the model's shadow images
        committed = model.cfg_of_set(model.shadow[c]);
        after = committed.dbp;

        wait_phase(c, start);
        transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_COMMIT_MASK, 4'hF, data,
                 error, waits, done);
        dbp_check(!error && waits == 0, "DBP COMMIT waited or failed");
        dbp_check(vif.ch_cfg[c].dbp == previous, $sformatf(
                  "ch%0d ch_cfg.dbp changed in the clock of COMMIT", c));
        // A write after COMMIT stays out of the committed set
        later_xi = rng.word();
        fork
          write(ch_addr(c, BMJ_CDE_CH_DBP_XI_OFFSET), later_xi, error);
          begin
            changes = 0;
            for (int n = 0; n < 2 * period + 2; n++) begin
              boundary = vif.ch_boundary[c];
              seen = vif.ch_cfg[c].dbp;
              idle(1);
              if (vif.ch_cfg[c].dbp != seen) begin
                changes++;
                dbp_check(boundary, $sformatf(
                          "ch%0d ch_cfg.dbp changed after a clock with no boundary", c));
              end
            end
          end
        join
        dbp_check(changes <= 1, $sformatf("ch%0d ch_cfg.dbp changed %0d times", c, changes));
        dbp_check(vif.ch_cfg[c].dbp == after, $sformatf(
                  "ch%0d ch_cfg.dbp %h after the boundary, expected %h", c, vif.ch_cfg[c].dbp, after
                  ));
      end
    end
  endtask

  // ----------------------------------------------------------------------------
  // Second interrupt pair
  // ----------------------------------------------------------------------------
  // Events are presented in one clock only, as in the first pair's meet test
  task automatic irq2_clear_against(int event_clock, output logic [31:0] status);
    bit error;
    evt_constant = dbp_event();
    if (event_clock == 0) begin
      foreach (evt_mode[c]) evt_mode[c] = EVT_CONSTANT;
      idle(1);
    end
    fork
      write(BMJ_CDE_IRQ2_STATUS_OFFSET, 32'hFFFF_FFFF, error);
      begin
        if (event_clock > 0) begin
          idle(event_clock - 1);
          foreach (evt_mode[c]) evt_mode[c] = EVT_CONSTANT;
          idle(1);
        end
        foreach (evt_mode[c]) evt_mode[c] = EVT_OFF;
      end
    join
    idle(2);
    read(BMJ_CDE_IRQ2_STATUS_OFFSET, status, error);
  endtask

  task automatic test_irq2();
    logic [31:0] data;
    logic [31:0] status;
    logic [31:0] enable;
    bit error;
    foreach (evt_mode[c]) evt_mode[c] = EVT_OFF;
    idle(2);
    write(BMJ_CDE_IRQ_STATUS_OFFSET, 32'hFFFF_FFFF, error);
    write(BMJ_CDE_IRQ2_STATUS_OFFSET, 32'hFFFF_FFFF, error);
    write(BMJ_CDE_IRQ_ENABLE_OFFSET, 32'h0, error);
    write(BMJ_CDE_IRQ2_ENABLE_OFFSET, 32'h0, error);

    // Events of the first pair leave the second alone, and the reverse
    evt_constant = full_event();
    evt_constant.dbp_sat = 1'b0;
    evt_constant.pilot_lock = 1'b0;
    evt_constant.pilot_losses = '0;
    foreach (evt_mode[c]) evt_mode[c] = EVT_CONSTANT;
    idle(2);
    foreach (evt_mode[c]) evt_mode[c] = EVT_OFF;
    idle(1);
    read(BMJ_CDE_IRQ2_STATUS_OFFSET, data, error);
    dbp_check(!error && data == 0, $sformatf("IRQ2_STATUS %08h after first-pair events", data));
    write(BMJ_CDE_IRQ_STATUS_OFFSET, 32'hFFFF_FFFF, error);

    for (int c = 0; c < NC; c++) begin
      evt_constant = dbp_event();
      evt_mode[c]  = EVT_CONSTANT;
      idle(2);
      evt_mode[c] = EVT_OFF;
      idle(1);
      read(BMJ_CDE_IRQ2_STATUS_OFFSET, data, error);
      dbp_check(!error && data == irq2_bit_mask(c), $sformatf(
                "ch%0d IRQ2_STATUS %08h, expected %08h", c, data, irq2_bit_mask(c)));
      read(BMJ_CDE_IRQ_STATUS_OFFSET, data, error);
      dbp_check(!error && data == 0, $sformatf("IRQ_STATUS %08h after a DBP event", data));
      dbp_check(vif.irq == 1'b0, "irq with the second pair disabled");

      // irq from the second pair alone, the first pair fully enabled but clear
      write(BMJ_CDE_IRQ_ENABLE_OFFSET, 32'hFFFF_FFFF, error);
      write(BMJ_CDE_IRQ2_ENABLE_OFFSET, irq2_bit_mask(c), error);
      idle(1);
      dbp_check(vif.irq == 1'b1, $sformatf("ch%0d irq not raised by IRQ2", c));
      write(BMJ_CDE_IRQ2_ENABLE_OFFSET, irq2_all_mask() & ~irq2_bit_mask(c), error);
      idle(1);
      dbp_check(vif.irq == 1'b0, $sformatf("ch%0d irq with its IRQ2 bit disabled", c));
      write(BMJ_CDE_IRQ2_ENABLE_OFFSET, irq2_all_mask(), error);
      idle(1);
      dbp_check(vif.irq == 1'b1, $sformatf("ch%0d irq not raised after enable", c));

      // Write one to clear, in the strobed byte only
      write(BMJ_CDE_IRQ2_STATUS_OFFSET, 32'hFFFF_FFFF, error, ~(4'h1 << c));
      read(BMJ_CDE_IRQ2_STATUS_OFFSET, data, error);
      dbp_check(data == irq2_bit_mask(c), $sformatf("unstrobed IRQ2 clear took effect %08h", data));
      write(BMJ_CDE_IRQ2_STATUS_OFFSET, ~irq2_bit_mask(c), error);
      read(BMJ_CDE_IRQ2_STATUS_OFFSET, data, error);
      dbp_check(data == irq2_bit_mask(c), $sformatf("write of zero cleared IRQ2 %08h", data));
      write(BMJ_CDE_IRQ2_STATUS_OFFSET, irq2_bit_mask(c), error);
      read(BMJ_CDE_IRQ2_STATUS_OFFSET, data, error);
      dbp_check(data == 0, $sformatf("IRQ2_STATUS not cleared %08h", data));
      dbp_check(vif.irq == 1'b0, "irq after the IRQ2 clear");
      write(BMJ_CDE_IRQ_ENABLE_OFFSET, 32'h0, error);
      write(BMJ_CDE_IRQ2_ENABLE_OFFSET, 32'h0, error);
    end

    // Clear in the setup phase, the access phase and the clock after an event
    write(BMJ_CDE_IRQ2_ENABLE_OFFSET, 32'hFFFF_FFFF, error);
    irq2_clear_against(0, status);
    dbp_check(status == 0, $sformatf(
              "IRQ2 event of the setup phase survived the clear: %08h", status));
    dbp_check(vif.irq == 1'b0, "irq after IRQ2 events cleared in the setup phase");
    irq2_clear_against(1, status);
    dbp_check(status == irq2_all_mask(), $sformatf(
              "IRQ2 clear in the clock of an event: %08h, expected %08h", status, irq2_all_mask()));
    dbp_check(vif.irq == 1'b1, "irq low after the IRQ2 clear met an event");
    write(BMJ_CDE_IRQ2_STATUS_OFFSET, 32'hFFFF_FFFF, error);
    irq2_clear_against(2, status);
    dbp_check(status == irq2_all_mask(), $sformatf("IRQ2 events after the clear lost: %08h", status
              ));
    write(BMJ_CDE_IRQ2_STATUS_OFFSET, 32'hFFFF_FFFF, error);

    // Events in a channel reset are not flagged, and both registers keep
    // their values through it
    for (int c = 0; c < NC; c++) begin
      set_reset_request(c, 1'b1);
      wait_in_reset(c, 1'b1);
      evt_constant = dbp_event();
      evt_mode[c]  = EVT_CONSTANT;
      idle(3);
      evt_mode[c] = EVT_OFF;
      idle(1);
      read(BMJ_CDE_IRQ2_STATUS_OFFSET, data, error);
      dbp_check(!error && data == 0, $sformatf("ch%0d IRQ2 event in reset flagged %08h", c, data));
      set_reset_request(c, 1'b0);
      wait_in_reset(c, 1'b0);
      write(ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_SNAPSHOT_MASK, error);
      read(ch_addr(c, BMJ_CDE_CH_DBP_SATS_OFFSET), data, error);
      dbp_check(!error && data == 0, $sformatf("ch%0d DBP_SATS counted in reset: %0d", c, data));
    end
    evt_constant = dbp_event();
    foreach (evt_mode[c]) evt_mode[c] = EVT_CONSTANT;
    idle(2);
    foreach (evt_mode[c]) evt_mode[c] = EVT_OFF;
    idle(1);
    enable = rng.word() & irq2_all_mask();
    write(BMJ_CDE_IRQ2_ENABLE_OFFSET, enable, error);
    status = irq2_all_mask();
    for (int c = 0; c < NC; c++) begin
      write(BMJ_CDE_IRQ2_STATUS_OFFSET, irq2_bit_mask((c + 1) % NC), error);
      status = status & ~irq2_bit_mask((c + 1) % NC);
      set_reset_request(c, 1'b1);
      wait_in_reset(c, 1'b1);
      idle(3);
      read(BMJ_CDE_IRQ2_STATUS_OFFSET, data, error);
      dbp_check(!error && data == status, $sformatf(
                "IRQ2_STATUS %08h in channel %0d reset, expected %08h", data, c, status));
      set_reset_request(c, 1'b0);
      wait_in_reset(c, 1'b0);
      read(BMJ_CDE_IRQ2_STATUS_OFFSET, data, error);
      dbp_check(!error && data == status, $sformatf(
                "IRQ2_STATUS %08h after channel %0d reset, expected %08h", data, c, status));
      read(BMJ_CDE_IRQ2_ENABLE_OFFSET, data, error);
      dbp_check(!error && data == enable, $sformatf(
                "IRQ2_ENABLE %08h after channel %0d reset, expected %08h", data, c, enable));
      dbp_check(vif.irq == ((status & enable) != 0), "irq after a channel reset");
    end
    write(BMJ_CDE_IRQ2_STATUS_OFFSET, 32'hFFFF_FFFF, error);
    write(BMJ_CDE_IRQ2_ENABLE_OFFSET, 32'h0, error);
    foreach (evt_mode[c]) evt_mode[c] = EVT_RANDOM;
  endtask

  // ----------------------------------------------------------------------------
  // DBP_SATS count, snapshot and clear against the event of their clock
  // ----------------------------------------------------------------------------
  task automatic test_dbp_sats();
    logic [31:0] data;
    logic [31:0] first;
    bit error;
    int waits;
    longint cleared;
    longint taken;
    longint again;
    foreach (evt_mode[c]) evt_mode[c] = EVT_OFF;
    idle(2);
    for (int c = 0; c < NC; c++) begin
      evt_constant = dbp_event();
      evt_mode[c]  = EVT_CONSTANT;
      idle(2);
      transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET),
               BMJ_CDE_CH_CMD_SNAPSHOT_MASK | BMJ_CDE_CH_CMD_CLEAR_MASK, 4'hF, data, error, waits,
               cleared);
      idle(3 + rng.below(20));
      transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_SNAPSHOT_MASK, 4'hF, data,
               error, waits, taken);
      read(ch_addr(c, BMJ_CDE_CH_DBP_SATS_OFFSET), first, error);
      dbp_check(!error && longint'(first) == taken - cleared, $sformatf(
                "ch%0d DBP_SATS %0d over %0d clocks of events", c, first, taken - cleared));
      // The snapshot holds until the next SNAPSHOT
      idle(5);
      read(ch_addr(c, BMJ_CDE_CH_DBP_SATS_OFFSET), data, error);
      dbp_check(!error && data == first, "DBP_SATS snapshot moved without SNAPSHOT");
      transfer(1'b1, ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_SNAPSHOT_MASK, 4'hF, data,
               error, waits, again);
      evt_mode[c] = EVT_OFF;
      read(ch_addr(c, BMJ_CDE_CH_DBP_SATS_OFFSET), data, error);
      dbp_check(!error && longint'(data) == again - cleared, $sformatf(
                "ch%0d DBP_SATS %0d over %0d clocks of events", c, data, again - cleared));
      // A channel reset clears the counter and its snapshot
      set_reset_request(c, 1'b1);
      wait_in_reset(c, 1'b1);
      set_reset_request(c, 1'b0);
      wait_in_reset(c, 1'b0);
      read(ch_addr(c, BMJ_CDE_CH_DBP_SATS_OFFSET), data, error);
      dbp_check(!error && data == 0, $sformatf("ch%0d DBP_SATS snapshot after reset %0d", c, data));
      write(ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_SNAPSHOT_MASK, error);
      read(ch_addr(c, BMJ_CDE_CH_DBP_SATS_OFFSET), data, error);
      dbp_check(!error && data == 0, $sformatf("ch%0d DBP_SATS count after reset %0d", c, data));
    end
    foreach (evt_mode[c]) evt_mode[c] = EVT_RANDOM;
  endtask
endclass
