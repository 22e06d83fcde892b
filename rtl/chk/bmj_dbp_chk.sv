// ============================================================================
// bmj_dbp_chk.sv
// Assertions on the backpropagation unit
// ============================================================================

module bmj_dbp_chk
  import bmj_pkg::*;
#(
    parameter int SAMPLES = LANES
) (
    input logic                   clk,
    input logic                   rst_n,
    input cpx_t     [SAMPLES-1:0] in_x,
    input cpx_t     [SAMPLES-1:0] in_y,
    input side_t                  in_side,
    input dbp_cfg_t               in_cfg,
    input cpx_t     [SAMPLES-1:0] out_x,
    input cpx_t     [SAMPLES-1:0] out_y,
    input side_t                  out_side,
    input logic                   out_sat
);

  // Cleared by the same reset as the unit, so the properties look only at
  // words that entered after the reset ended
  int unsigned                            chk_cycles_q;
  side_t       [LAT_DBP-1:0]              chk_side_line_q;
  logic        [LAT_DBP-1:0]              chk_en_line_q;
  cpx_t        [LAT_DBP-1:0][SAMPLES-1:0] chk_x_line_q;
  cpx_t        [LAT_DBP-1:0][SAMPLES-1:0] chk_y_line_q;
  logic                                   chk_live;
  logic                                   chk_next_first;
  logic                                   chk_word_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_cycles_q    <= 0;
      chk_side_line_q <= '0;
      chk_en_line_q   <= '0;
    end else begin
      if (chk_cycles_q < LAT_DBP) begin
        chk_cycles_q <= chk_cycles_q + 1;
      end
      chk_side_line_q <= {chk_side_line_q[LAT_DBP-2:0], in_side};
      chk_en_line_q   <= {chk_en_line_q[LAT_DBP-2:0], in_cfg.en};
    end
  end

  // Data words are not reset, as in the unit
  always_ff @(posedge clk) begin
    chk_x_line_q <= {chk_x_line_q[LAT_DBP-2:0], in_x};
    chk_y_line_q <= {chk_y_line_q[LAT_DBP-2:0], in_y};
  end

  assign chk_live       = (chk_cycles_q >= LAT_DBP);
  assign chk_next_first = chk_side_line_q[LAT_DBP-2].first;

  // Words still unknown from power-up are left out, because a four-state
  // simulator makes the whole rotation of a partly unknown sample unknown
  assign chk_word_known = !$isunknown({chk_x_line_q[LAT_DBP-1], chk_y_line_q[LAT_DBP-1]});

  // --------------------------------------------------------------------------
  // Fixed latency
  // --------------------------------------------------------------------------
  side_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_live |-> (out_side == chk_side_line_q[LAT_DBP-1]))
  else $error("backpropagation sideband is not its input delayed by LAT_DBP");

  // --------------------------------------------------------------------------
  // Saturation event on the last word of a block
  // --------------------------------------------------------------------------
  // The word behind the leaving one opens the next block
  sat_on_block_end :
  assert property (@(posedge clk) disable iff (!rst_n) out_sat |-> (chk_live && chk_next_first))
  else $error("backpropagation saturation event away from the last word of a block");

  // --------------------------------------------------------------------------
  // Exact delay while disabled
  // --------------------------------------------------------------------------
  disabled_exact_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
    (chk_live && !chk_en_line_q[LAT_DBP-1] && chk_word_known)
        |-> ((out_x == chk_x_line_q[LAT_DBP-1]) && (out_y == chk_y_line_q[LAT_DBP-1])))
  else $error("disabled backpropagation output differs from its input of LAT_DBP clocks before");

  disabled_no_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    (chk_live && !chk_en_line_q[LAT_DBP-1]) |-> !out_sat)
  else $error("backpropagation saturation event on a disabled word");

endmodule

bind bmj_dbp bmj_dbp_chk #(
    .SAMPLES(SAMPLES)
) u_dbp_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_x    (in_x),
    .in_y    (in_y),
    .in_side (in_side),
    .in_cfg  (in_cfg),
    .out_x   (out_x),
    .out_y   (out_y),
    .out_side(out_side),
    .out_sat (out_sat)
);
