// ============================================================================
// bmj_pilot_delay_chk.sv
// Assertions on the pilot unit's latency and bypass
// ============================================================================

module bmj_pilot_delay_chk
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

  // Cleared by the same reset as the unit, so the properties look only at
  // words that entered after the reset ended
  int unsigned                           chk_cycles_q;
  side_t       [LAT_PILOT-1:0]           chk_side_line_q;
  logic        [LAT_PILOT-1:0]           chk_en_line_q;
  cpx_t        [LAT_PILOT-1:0][SYMS-1:0] chk_x_line_q;
  cpx_t        [LAT_PILOT-1:0][SYMS-1:0] chk_y_line_q;
  theta_t      [LAT_PILOT-1:0][SYMS-1:0] chk_phase_line_q;
  logic                                  chk_live;
  logic                                  chk_disabled;
  logic                                  chk_word_known;
  pilot_info_t [          1:0]           chk_info_off;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_cycles_q    <= 0;
      chk_side_line_q <= '0;
      chk_en_line_q   <= '0;
    end else begin
      if (chk_cycles_q < LAT_PILOT) begin
        chk_cycles_q <= chk_cycles_q + 1;
      end
      chk_side_line_q <= {chk_side_line_q[LAT_PILOT-2:0], in_side};
      chk_en_line_q   <= {chk_en_line_q[LAT_PILOT-2:0], in_cfg.en};
    end
  end

  // Data words are not reset, as in the unit
  always_ff @(posedge clk) begin
    chk_x_line_q     <= {chk_x_line_q[LAT_PILOT-2:0], in_x};
    chk_y_line_q     <= {chk_y_line_q[LAT_PILOT-2:0], in_y};
    chk_phase_line_q <= {chk_phase_line_q[LAT_PILOT-2:0], in_phase};
  end

  assign chk_live = (chk_cycles_q >= LAT_PILOT);
  assign chk_disabled = chk_live && !chk_en_line_q[LAT_PILOT-1];

  // Words still unknown from power-up are left out, because a four-state
  // simulator makes the whole rotation of a partly unknown symbol unknown
  assign chk_word_known = !$isunknown(
      {chk_x_line_q[LAT_PILOT-1], chk_y_line_q[LAT_PILOT-1], chk_phase_line_q[LAT_PILOT-1]}
  );

  // A disabled word is OFF, and only its change flag may be set
  always_comb begin
    chk_info_off = '0;
    for (int p = 0; p < 2; p++) begin
      chk_info_off[p].change = out_info[p].change;
    end
  end

  // --------------------------------------------------------------------------
  // Fixed latency and flush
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

endmodule

bind bmj_pilot bmj_pilot_delay_chk u_pilot_delay_chk (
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
