// ============================================================================
// bmj_regs_tb_tests_pilot.svh
// Pilot registers, counters and events
// ============================================================================

class tb_pilot_tests extends tb_dbp_tests;
  int pilot_checks;

  // Reset values and writable bits of the pilot registers
  localparam logic [31:0] PILOT_CTRL_RESET = 32'h0008_1110;
  localparam logic [31:0] CMA_RADIUS_RESET = 32'h0000_151F;
  localparam logic [31:0] FOE_CTRL_RESET = 32'h0000_0106;
  localparam logic [31:0] FOE_RING_SELECT = 32'h0000_1000;
  localparam logic [31:0] IRQ2_WRITABLE_LARGE = 32'h0707_0707;
  localparam logic [31:0] IRQ2_WRITABLE_SMALL = 32'h0000_0707;
  localparam logic [31:0] PILOT_SEQ_RESET[8] = '{
      32'h8E88_9CE8,
      32'h7AE6_0C8B,
      32'h5DF5_A324,
      32'hCB5A_A493,
      32'h846E_45A8,
      32'h71FD_DEB8,
      32'h2604_4573,
      32'hEAF5_58AC
  };

  function new(virtual bmj_regs_tb_if #(.NUM_CHANNELS(NC)) vif, longint unsigned seed);
    super.new(vif, seed);
    pilot_checks = 0;
  endfunction

  function void pilot_check(bit condition, string message);
    pilot_checks++;
    check(condition, message);
  endfunction

  function logic [11:0] seq_addr(int c, int r);
    return ch_addr(c, model.shadow_offset[S_PILOT_SEQ_X0+r]);
  endfunction

  task automatic commit_and_wait(int c);
    bit error;
    write(ch_addr(c, BMJ_CDE_CH_CMD_OFFSET), BMJ_CDE_CH_CMD_COMMIT_MASK, error);
    pilot_check(!error, $sformatf("ch%0d COMMIT refused", c));
    idle(2 * period + 2);
  endtask

  // ----------------------------------------------------------------------------
  // Reset values, from the tables rather than the header
  // ----------------------------------------------------------------------------
  task automatic test_pilot_reset();
    logic [31:0] data;
    bit error;
    stat_mode = 0;
    foreach (evt_mode[c]) evt_mode[c] = EVT_OFF;
    global_reset(3);
    idle(2);
    for (int c = 0; c < NC; c++) begin
      read(ch_addr(c, BMJ_CDE_CH_PILOT_CTRL_OFFSET), data, error);
      pilot_check(!error && data == PILOT_CTRL_RESET, $sformatf("ch%0d PILOT_CTRL %08h", c, data));
      read(ch_addr(c, BMJ_CDE_CH_CMA_RADIUS_OFFSET), data, error);
      pilot_check(!error && data == CMA_RADIUS_RESET, $sformatf("ch%0d CMA_RADIUS %08h", c, data));
      read(ch_addr(c, BMJ_CDE_CH_FOE_CTRL_OFFSET), data, error);
      pilot_check(!error && data == FOE_CTRL_RESET, $sformatf("ch%0d FOE_CTRL %08h", c, data));
      for (int r = 0; r < 2 * PILOT_SEQ_REGS; r++) begin
        read(seq_addr(c, r), data, error);
        pilot_check(!error && data == PILOT_SEQ_RESET[r], $sformatf(
                    "ch%0d PILOT_SEQ register %0d reads %08h", c, r, data));
      end
      read(ch_addr(c, BMJ_CDE_CH_PILOT_STATUS_OFFSET), data, error);
      pilot_check(!error && data == 0, $sformatf("ch%0d PILOT_STATUS %08h", c, data));
      read(ch_addr(c, BMJ_CDE_CH_PILOT_ERRORS_OFFSET), data, error);
      pilot_check(!error && data == 0, $sformatf("ch%0d PILOT_ERRORS %08h", c, data));
      read(ch_addr(c, BMJ_CDE_CH_LOCK_LOSSES_OFFSET), data, error);
      pilot_check(!error && data == 0, $sformatf("ch%0d LOCK_LOSSES %08h", c, data));
      pilot_check(
          vif.ch_cfg[c].pilot.seq_x == bmj_pkg::PILOT_SEQ_X_RESET
                  && vif.ch_cfg[c].pilot.seq_y == bmj_pkg::PILOT_SEQ_Y_RESET,
          $sformatf("ch%0d ch_cfg.pilot sequences after reset", c));
      pilot_check(vif.ch_cfg[c].mimo_cma_radius == 16'd5407 && !vif.ch_cfg[c].foe_ring_select,
                  $sformatf("ch%0d ch_cfg CMA radius or ring select after reset", c));
      pilot_check(
          vif.ch_cfg[c].pilot.spacing == 2'd1 && vif.ch_cfg[c].pilot.half_window == 3'd1
                  && vif.ch_cfg[c].pilot.dwell == 3'd1 && vif.ch_cfg[c].pilot.threshold == 4'd8
                  && !vif.ch_cfg[c].pilot.en,
          $sformatf("ch%0d ch_cfg.pilot after reset", c));
    end
    stat_mode = 1;
    foreach (evt_mode[c]) evt_mode[c] = EVT_RANDOM;
  endtask

  // ----------------------------------------------------------------------------
  // PILOT_CTRL clamp in the shadow write, byte strobes included
  // ----------------------------------------------------------------------------
  task automatic test_pilot_ctrl_clamp();
    typedef struct {
      logic [31:0] data;
      logic [3:0]  strb;
      logic [31:0] want;
    } step_t;
    step_t steps[10];
    logic [31:0] data;
    bit error;
    int c;
    ch_cfg_t cfg;
    // SPACING 3 stored as 2, M of 7 clamped to 1, then strobes that write
    // M alone, SPACING alone and the byte of THRESHOLD alone
    steps = '{
        '{32'h000F_7731, 4'hF, 32'h000F_1721},
        '{32'h0000_7000, 4'h2, 32'h000F_1021},
        '{32'h0000_0000, 4'h1, 32'h000F_1000},
        '{32'h0000_7000, 4'h2, 32'h000F_7000},
        '{32'h0000_0010, 4'h1, 32'h000F_3010},
        '{32'h0000_0030, 4'h1, 32'h000F_1020},
        '{32'hFFFF_FFFF, 4'h4, 32'h000F_1020},
        '{32'h0000_3000, 4'h2, 32'h000F_1020},
        '{32'h0000_0011, 4'h1, 32'h000F_1011},
        '{32'hFFFF_FFFF, 4'hF, 32'h000F_1721}
    };
    c = NC - 1;
    for (int i = 0; i < $size(steps); i++) begin
      write(ch_addr(c, BMJ_CDE_CH_PILOT_CTRL_OFFSET), steps[i].data, error, steps[i].strb);
      read(ch_addr(c, BMJ_CDE_CH_PILOT_CTRL_OFFSET), data, error);
      pilot_check(!error && data == steps[i].want, $sformatf(
                  "PILOT_CTRL write %08h strobe %h reads %08h, expected %08h",
                  steps[i].data,
                  steps[i].strb,
                  data,
                  steps[i].want
                  ));
    end

    // The set that COMMIT applies is the stored one
    commit_and_wait(c);
    cfg = vif.ch_cfg[c];
    pilot_check(
        cfg.pilot.en && cfg.pilot.spacing == 2'd2 && cfg.pilot.dwell == 3'd7
                && cfg.pilot.half_window == 3'd1 && cfg.pilot.threshold == 4'hF,
        $sformatf("ch_cfg.pilot after COMMIT %h", cfg.pilot));
    write(ch_addr(c, BMJ_CDE_CH_PILOT_CTRL_OFFSET), PILOT_CTRL_RESET, error);
    commit_and_wait(c);
  endtask

  // ----------------------------------------------------------------------------
  // CMA_RADIUS, RING_SELECT and the sequences reach ch_cfg through COMMIT
  // ----------------------------------------------------------------------------
  task automatic test_pilot_settings();
    logic [31:0] data;
    logic [31:0] words[8];
    bit error;
    ch_cfg_t previous;
    ch_cfg_t cfg;
    for (int c = 0; c < NC; c++) begin
      previous = vif.ch_cfg[c];
      write(ch_addr(c, BMJ_CDE_CH_CMA_RADIUS_OFFSET), 32'hFFFF_0E6A, error);
      write(ch_addr(c, BMJ_CDE_CH_CMA_RADIUS_OFFSET), 32'h0000_1000, error, 4'h2);
      read(ch_addr(c, BMJ_CDE_CH_CMA_RADIUS_OFFSET), data, error);
      pilot_check(!error && data == 32'h0000_106A, $sformatf("ch%0d CMA_RADIUS %08h", c, data));
      write(ch_addr(c, BMJ_CDE_CH_FOE_CTRL_OFFSET), 32'hFFFF_FFFF, error);
      read(ch_addr(c, BMJ_CDE_CH_FOE_CTRL_OFFSET), data, error);
      pilot_check(!error && data == (32'h0000_010F | FOE_RING_SELECT), $sformatf(
                  "ch%0d FOE_CTRL %08h", c, data));
      for (int r = 0; r < 2 * PILOT_SEQ_REGS; r++) begin
        words[r] = rng.word();
        write(seq_addr(c, r), words[r], error);
        read(seq_addr(c, r), data, error);
        pilot_check(!error && data == words[r], $sformatf(
                    "ch%0d PILOT_SEQ register %0d reads %08h, written %08h", c, r, data, words[r]));
      end
      idle(2 * period + 2);
      pilot_check(vif.ch_cfg[c] == previous, $sformatf("ch%0d pilot shadows reached ch_cfg early", c
                  ));
      commit_and_wait(c);
      cfg = vif.ch_cfg[c];
      pilot_check(cfg.mimo_cma_radius == 16'h106A, $sformatf(
                  "ch%0d ch_cfg.mimo_cma_radius %h", c, cfg.mimo_cma_radius));
      pilot_check(cfg.foe_ring_select && cfg.foe_en && cfg.foe_avg_log2 == 4'hF, $sformatf(
                  "ch%0d ch_cfg ring select %0b", c, cfg.foe_ring_select));
      for (int r = 0; r < PILOT_SEQ_REGS; r++) begin
        pilot_check(
            cfg.pilot.seq_x[32*r+:32] == words[r]
                    && cfg.pilot.seq_y[32*r+:32] == words[PILOT_SEQ_REGS+r],
            $sformatf("ch%0d ch_cfg.pilot sequence word %0d", c, r));
      end

      // Back to the reset values
      write(ch_addr(c, BMJ_CDE_CH_CMA_RADIUS_OFFSET), CMA_RADIUS_RESET, error);
      write(ch_addr(c, BMJ_CDE_CH_FOE_CTRL_OFFSET), FOE_CTRL_RESET, error);
      for (int r = 0; r < 2 * PILOT_SEQ_REGS; r++) write(seq_addr(c, r), PILOT_SEQ_RESET[r], error);
      commit_and_wait(c);
      pilot_check(
          vif.ch_cfg[c].pilot.seq_x == bmj_pkg::PILOT_SEQ_X_RESET && !vif.ch_cfg[c].foe_ring_select,
          $sformatf("ch%0d settings not restored", c));
    end
  endtask

  // ----------------------------------------------------------------------------
  // PILOT_STATUS live, and refused while the channel is in reset
  // ----------------------------------------------------------------------------
  task automatic test_pilot_status();
    logic [31:0] data;
    bit error;
    int c;
    c = 0;
    stat_mode = 2;
    for (int i = 0; i < 4; i++) begin
      stat_pilot = rng.word();
      idle(1);
      read(ch_addr(c, BMJ_CDE_CH_PILOT_STATUS_OFFSET), data, error);
      pilot_check(!error && data == stat_pilot, $sformatf(
                  "PILOT_STATUS %08h, ch_stat.pilot %08h", data, stat_pilot));
    end
    set_reset_request(c, 1'b1);
    wait_in_reset(c, 1'b1);
    read(ch_addr(c, BMJ_CDE_CH_PILOT_STATUS_OFFSET), data, error);
    pilot_check(error, "PILOT_STATUS read in reset completed without pslverr");
    read(ch_addr(c, BMJ_CDE_CH_PILOT_ERRORS_OFFSET), data, error);
    pilot_check(error, "PILOT_ERRORS read in reset completed without pslverr");
    read(ch_addr(c, BMJ_CDE_CH_PILOT_CTRL_OFFSET), data, error);
    pilot_check(!error, "PILOT_CTRL read in reset refused");
    set_reset_request(c, 1'b0);
    wait_in_reset(c, 1'b0);
    read(ch_addr(c, BMJ_CDE_CH_PILOT_STATUS_OFFSET), data, error);
    pilot_check(!error && data == stat_pilot, $sformatf("PILOT_STATUS %08h after the reset", data));
    stat_mode = 1;
  endtask

  // ----------------------------------------------------------------------------
  // Events 1 and 2 of the second pair, and their writable bits
  // ----------------------------------------------------------------------------
  task automatic test_pilot_events();
    logic [31:0] data;
    logic [31:0] writable;
    logic [31:0] lock_bit;
    logic [31:0] loss_bit;
    bit error;
    writable = SMALL ? IRQ2_WRITABLE_SMALL : IRQ2_WRITABLE_LARGE;
    foreach (evt_mode[c]) evt_mode[c] = EVT_OFF;
    idle(2);
    write(BMJ_CDE_IRQ2_STATUS_OFFSET, 32'hFFFF_FFFF, error);
    write(BMJ_CDE_IRQ2_ENABLE_OFFSET, 32'hFFFF_FFFF, error);
    read(BMJ_CDE_IRQ2_ENABLE_OFFSET, data, error);
    pilot_check(!error && data == writable, $sformatf("IRQ2_ENABLE writable bits %08h", data));
    write(BMJ_CDE_IRQ2_ENABLE_OFFSET, 32'h0, error);

    for (int c = 0; c < NC; c++) begin
      lock_bit = 32'h1 << (8 * c + IRQ2_EVT_PILOT_LOCK);
      loss_bit = 32'h1 << (8 * c + IRQ2_EVT_PILOT_LOSS);
      evt_constant = '0;
      evt_constant.pilot_lock = 1'b1;
      evt_mode[c] = EVT_CONSTANT;
      idle(1);
      evt_mode[c] = EVT_OFF;
      idle(1);
      read(BMJ_CDE_IRQ2_STATUS_OFFSET, data, error);
      pilot_check(!error && data == lock_bit, $sformatf(
                  "ch%0d IRQ2_STATUS %08h after a lock, expected %08h", c, data, lock_bit));

      // Both polarizations lose lock in one word: one status bit, two losses
      evt_constant = '0;
      evt_constant.pilot_losses = 2'd2;
      evt_mode[c] = EVT_CONSTANT;
      idle(1);
      evt_mode[c] = EVT_OFF;
      idle(1);
      read(BMJ_CDE_IRQ2_STATUS_OFFSET, data, error);
      pilot_check(!error && data == (lock_bit | loss_bit), $sformatf(
                  "ch%0d IRQ2_STATUS %08h after a loss", c, data));
      write(BMJ_CDE_IRQ2_ENABLE_OFFSET, loss_bit, error);
      idle(1);
      pilot_check(vif.irq == 1'b1, $sformatf("ch%0d irq not raised by a lock loss", c));
      write(BMJ_CDE_IRQ2_STATUS_OFFSET, loss_bit, error);
      idle(1);
      pilot_check(vif.irq == 1'b0, $sformatf("ch%0d irq after clearing the loss", c));
      read(BMJ_CDE_IRQ2_STATUS_OFFSET, data, error);
      pilot_check(!error && data == lock_bit, $sformatf(
                  "ch%0d IRQ2_STATUS %08h after clearing the loss", c, data));
      write(BMJ_CDE_IRQ2_STATUS_OFFSET, 32'hFFFF_FFFF, error);
      write(BMJ_CDE_IRQ2_ENABLE_OFFSET, 32'h0, error);
    end

    // Events 3 to 7 read zero and ignore writes
    write(BMJ_CDE_IRQ2_ENABLE_OFFSET, ~writable, error);
    read(BMJ_CDE_IRQ2_ENABLE_OFFSET, data, error);
    pilot_check(!error && data == 0, $sformatf("IRQ2_ENABLE unlisted bits %08h", data));
    foreach (evt_mode[c]) evt_mode[c] = EVT_RANDOM;
  endtask

  task automatic test_pilot_registers();
    test_pilot_reset();
    test_pilot_ctrl_clamp();
    test_pilot_settings();
    test_pilot_status();
    test_pilot_events();
  endtask
endclass
