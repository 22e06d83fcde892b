// ============================================================================
// bmj_pilot_chk.sv
// Assertions on the pilot unit and its bypass
// ============================================================================

module bmj_pilot_chk
  import bmj_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input cpx_t        [SYMS-1:0]           in_x,
    input cpx_t        [SYMS-1:0]           in_y,
    input side_t                            in_side,
    input theta_t      [SYMS-1:0]           in_phase,
    input pilot_cfg_t                       in_cfg,
    input cpx_t        [SYMS-1:0]           out_x,
    input cpx_t        [SYMS-1:0]           out_y,
    input side_t                            out_side,
    input theta_t      [     1:0][SYMS-1:0] out_phase,
    input pilot_info_t [     1:0]           out_info
);

  localparam int POLS = 2;
  localparam int TABLE_SHIFT = 4;

  // Cleared by the same reset as the unit, so the properties look only at
  // words that entered after the reset ended
  int unsigned                           chk_cycles_q;
  pilot_cfg_t                            chk_cfg_q;
  side_t       [LAT_PILOT-1:0]           chk_side_line_q;
  logic        [LAT_PILOT-1:0]           chk_restart_line_q;
  logic        [LAT_PILOT-1:0]           chk_en_line_q;
  cpx_t        [LAT_PILOT-1:0][SYMS-1:0] chk_x_line_q;
  cpx_t        [LAT_PILOT-1:0][SYMS-1:0] chk_y_line_q;
  theta_t      [LAT_PILOT-1:0][SYMS-1:0] chk_phase_line_q;
  logic        [     POLS-1:0]           chk_locked_q;
  pilot_info_t [     POLS-1:0]           chk_info_q;
  logic                                  chk_live;
  logic                                  chk_restart_out;
  logic                                  chk_disabled;
  logic                                  chk_word_known;
  logic        [     POLS-1:0]           chk_never_locked;
  logic        [     POLS-1:0]           chk_rotation_exact;
  logic        [     POLS-1:0]           chk_phase_on_grid;
  pilot_info_t [     POLS-1:0]           chk_info_off;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_cycles_q       <= 0;
      chk_cfg_q          <= '0;
      chk_side_line_q    <= '0;
      chk_restart_line_q <= '0;
      chk_en_line_q      <= '0;
      chk_locked_q       <= '0;
      chk_info_q         <= '0;
    end else begin
      if (chk_cycles_q < LAT_PILOT) begin
        chk_cycles_q <= chk_cycles_q + 1;
      end
      chk_cfg_q          <= in_cfg;
      chk_side_line_q    <= {chk_side_line_q[LAT_PILOT-2:0], in_side};
      chk_restart_line_q <= {chk_restart_line_q[LAT_PILOT-2:0], in_cfg != chk_cfg_q};
      chk_en_line_q      <= {chk_en_line_q[LAT_PILOT-2:0], in_cfg.en};
      chk_info_q         <= out_info;
      for (int p = 0; p < POLS; p++) begin
        if (chk_live && chk_restart_out) begin
          chk_locked_q[p] <= 1'b0;
        end else if (chk_live && (out_info[p].state == PILOT_LOCKED)) begin
          chk_locked_q[p] <= 1'b1;
        end
      end
    end
  end

  // Data words are not reset, as in the unit
  always_ff @(posedge clk) begin
    chk_x_line_q     <= {chk_x_line_q[LAT_PILOT-2:0], in_x};
    chk_y_line_q     <= {chk_y_line_q[LAT_PILOT-2:0], in_y};
    chk_phase_line_q <= {chk_phase_line_q[LAT_PILOT-2:0], in_phase};
  end

  assign chk_live = (chk_cycles_q >= LAT_PILOT);
  assign chk_restart_out = chk_restart_line_q[LAT_PILOT-1];
  assign chk_disabled = chk_live && !chk_en_line_q[LAT_PILOT-1];

  // Words still unknown from power-up are left out, because a four-state
  // simulator makes the whole rotation of a partly unknown symbol unknown
  assign chk_word_known = !$isunknown(
      {chk_x_line_q[LAT_PILOT-1], chk_y_line_q[LAT_PILOT-1], chk_phase_line_q[LAT_PILOT-1]}
  );

  // A disabled word is OFF, and only its change flag may be set
  always_comb begin
    chk_info_off = '0;
    for (int p = 0; p < POLS; p++) begin
      chk_info_off[p].change = out_info[p].change;
    end
  end

  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      chk_never_locked[p] = (chk_restart_out || !chk_locked_q[p])
          && (out_info[p].state != PILOT_LOCKED);
      chk_rotation_exact[p] = (out_phase[p] == chk_phase_line_q[LAT_PILOT-1])
          && (p == 0 ? (out_x == chk_x_line_q[LAT_PILOT-1]) : (out_y == chk_y_line_q[LAT_PILOT-1]));
      chk_phase_on_grid[p] = 1'b1;
      for (int i = 0; i < SYMS; i++) begin
        if ((out_phase[p][i] - chk_phase_line_q[LAT_PILOT-1][i]) % (1 << TABLE_SHIFT) != 0) begin
          chk_phase_on_grid[p] = 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Fixed latency and reset
  // --------------------------------------------------------------------------
  side_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_live |-> (out_side == chk_side_line_q[LAT_PILOT-1]))
  else $error("pilot sideband is not its input delayed by LAT_PILOT");

  flushed_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    !chk_live |-> (!out_side.valid && (out_info == '0)))
  else $error("pilot word valid or described within LAT_PILOT clocks of a reset");

  // --------------------------------------------------------------------------
  // Exact delay while disabled
  // --------------------------------------------------------------------------
  disabled_exact_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
    (chk_disabled && chk_word_known)
        |-> ((out_x == chk_x_line_q[LAT_PILOT-1]) && (out_y == chk_y_line_q[LAT_PILOT-1])
             && (out_phase[0] == chk_phase_line_q[LAT_PILOT-1])
             && (out_phase[1] == chk_phase_line_q[LAT_PILOT-1])))
  else $error("disabled pilot output differs from its input of LAT_PILOT clocks before");

  disabled_off :
  assert property (@(posedge clk) disable iff (!rst_n) chk_disabled |-> (out_info == chk_info_off))
  else $error("disabled pilot word not described as OFF");

  // --------------------------------------------------------------------------
  // Bit for bit until the first lock
  // --------------------------------------------------------------------------
  for (genvar p = 0; p < POLS; p++) begin : g_pol
    pass_until_lock :
    assert property (@(posedge clk) disable iff (!rst_n)
      (chk_live && chk_word_known && chk_never_locked[p]) |-> chk_rotation_exact[p])
    else $error("pilot polarization %0d changed a word before its first lock", p);

    off_is_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
      (chk_live && chk_word_known && (out_info[p].state == PILOT_OFF)) |-> chk_rotation_exact[p])
    else $error("pilot polarization %0d changed a word with pilot mode off", p);

    phase_on_table_grid :
    assert property (@(posedge clk) disable iff (!rst_n)
      (chk_live && chk_word_known) |-> chk_phase_on_grid[p])
    else $error("pilot polarization %0d removed a phase off the table grid", p);

    // ------------------------------------------------------------------------
    // Description
    // ------------------------------------------------------------------------
    candidate_only_when_tracked :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((out_info[p].state == PILOT_OFF) || (out_info[p].state == PILOT_SEARCH))
          |-> ((out_info[p].sequence_id == 1'b0) && (out_info[p].position == '0)
              && (out_info[p].shift == '0) && (out_info[p].spacing == '0)
              && (out_info[p].index == '0) && (out_info[p].errors == '0)))
    else $error("pilot polarization %0d describes a candidate while not tracking", p);

    errors_only_when_locked :
    assert property (@(posedge clk) disable iff (!rst_n)
      (out_info[p].state != PILOT_LOCKED) |-> (out_info[p].errors == '0))
    else $error("pilot polarization %0d reports errors outside LOCKED", p);

    errors_per_word :
    assert property (@(posedge clk) disable iff (!rst_n)
      (out_info[p].state == PILOT_LOCKED)
          |-> (out_info[p].spacing != 2'd3)
              && (out_info[p].errors <= 3'(4 >> out_info[p].spacing)))
    else $error("pilot polarization %0d reports more errors than pilots in a word", p);

    // ------------------------------------------------------------------------
    // State order
    // ------------------------------------------------------------------------
    verify_after_search :
    assert property (@(posedge clk) disable iff (!rst_n)
      (chk_live && (out_info[p].state == PILOT_VERIFY)
          && (chk_info_q[p].state != PILOT_VERIFY))
          |-> (chk_info_q[p].state == PILOT_SEARCH))
    else $error("pilot polarization %0d entered VERIFY from a state other than SEARCH", p);

    locked_after_verify :
    assert property (@(posedge clk) disable iff (!rst_n)
      (chk_live && (out_info[p].state == PILOT_LOCKED)
          && (chk_info_q[p].state != PILOT_LOCKED))
          |-> ((chk_info_q[p].state == PILOT_VERIFY) && out_info[p].change))
    else $error("pilot polarization %0d locked without a verify frame or change flag", p);

    off_only_at_restart :
    assert property (@(posedge clk) disable iff (!rst_n)
      (chk_live && (out_info[p].state == PILOT_OFF) && (chk_info_q[p].state != PILOT_OFF))
          |-> chk_restart_out)
    else $error("pilot polarization %0d turned OFF away from a restart word", p);

    loss_from_locked :
    assert property (@(posedge clk) disable iff (!rst_n)
      (chk_live && out_info[p].loss)
          |-> ((out_info[p].state == PILOT_SEARCH) && (chk_info_q[p].state == PILOT_LOCKED)
              && out_info[p].change && !chk_restart_out))
    else $error("pilot polarization %0d lost a lock it did not hold", p);

    locked_keeps_candidate :
    assert property (@(posedge clk) disable iff (!rst_n)
      (chk_live && (out_info[p].state == PILOT_LOCKED))
          |-> ((out_info[p].sequence_id == chk_info_q[p].sequence_id)
              && (out_info[p].position == chk_info_q[p].position)
              && (out_info[p].shift == chk_info_q[p].shift)))
    else $error("pilot polarization %0d changed its candidate under a lock", p);
  end

endmodule

bind bmj_pilot bmj_pilot_chk u_pilot_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_x     (in_x),
    .in_y     (in_y),
    .in_side  (in_side),
    .in_phase (in_phase),
    .in_cfg   (in_cfg),
    .out_x    (out_x),
    .out_y    (out_y),
    .out_side (out_side),
    .out_phase(out_phase),
    .out_info (out_info)
);
