// ============================================================================
// bmj_bps_chk.sv
// Assertions of the phase search
// ============================================================================

module bmj_bps_chk
  import bmj_pkg::*;
#(
    parameter int SYMBOLS  = SYMS,
    parameter int ST_SLIPS = 24
) (
    input logic                            clk,
    input logic                            rst_n,
    input side_t                           in_side,
    input side_t                           out_side,
    input pilot_info_t [              1:0] in_pilot_info,
    input pilot_info_t [              1:0] out_pilot_info,
    input logic                            grad_valid,
    input logic        [   SLIP_CNT_W-1:0] out_slips,
    input logic        [$clog2(SYMBOLS):0] pol_slips     [2],
    input logic        [              1:0] pol_quadrant  [2][SYMBOLS]
);

  // --------------------------------------------------------------------------
  // Reference delay lines, cleared by reset
  // --------------------------------------------------------------------------
  // Entry k holds the word that entered k + 1 clocks ago
  localparam int DEPTH = LAT_BPS + LAT_FEC;

  side_t             side_q       [DEPTH];
  pilot_info_t [1:0] info_q       [DEPTH];
  logic        [1:0] gap_q        [DEPTH];
  logic        [1:0] in_change;
  logic        [1:0] gap_change_q;

  assign in_change = {in_pilot_info[1].change, in_pilot_info[0].change};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_change_q <= '0;
      for (int k = 0; k < DEPTH; k++) begin
        side_q[k] <= SIDE_IDLE;
        info_q[k] <= '0;
        gap_q[k]  <= '0;
      end
    end else begin
      // Change flags of the invalid words since the last valid word
      gap_change_q <= in_side.valid ? 2'b00 : gap_change_q | in_change;
      side_q[0]    <= in_side;
      info_q[0]    <= in_pilot_info;
      gap_q[0]     <= gap_change_q;
      for (int k = 1; k < DEPTH; k++) begin
        side_q[k] <= side_q[k-1];
        info_q[k] <= info_q[k-1];
        gap_q[k]  <= gap_q[k-1];
      end
    end
  end

  // A word's slips count only if it is unlocked, neither it nor the next word
  // has the change flag, and no invalid word between it and the valid word
  // before it has one
  function automatic logic countable(pilot_info_t word, pilot_info_t next_word, logic gap);
    return (word.state != PILOT_LOCKED) && !word.change && !next_word.change && !gap;
  endfunction

  logic [1:0] count_out;
  logic [1:0] count_slips;
  logic [1:0] locked_slips;
  logic [1:0] quadrant_zero;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      count_out[p] = countable(info_q[DEPTH-1][p], info_q[DEPTH-2][p], gap_q[DEPTH-1][p]);
      count_slips[p] =
          countable(info_q[ST_SLIPS-1][p], info_q[ST_SLIPS-2][p], gap_q[ST_SLIPS-1][p]);
      locked_slips[p] = info_q[ST_SLIPS-1][p].state == PILOT_LOCKED;
      quadrant_zero[p] = 1'b1;
      for (int i = 0; i < SYMBOLS; i++) begin
        quadrant_zero[p] = quadrant_zero[p] && (pol_quadrant[p][i] == 2'd0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // Case equality, because the pilot unit leaves the fields other than valid
  // and first unknown on its words out of reset, and the delay must carry an
  // unknown bit exactly as it came. The description is known on every word.
  a_side_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_side === side_q[LAT_BPS-1]);

  a_pilot_info_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_pilot_info == info_q[LAT_BPS-1]);

  // Gradient returns carry the timing of the output word
  a_grad_valid :
  assert property (@(posedge clk) disable iff (!rst_n) grad_valid == out_side.valid);

  // Slips are counted only in valid words, at most one per symbol, and leave
  // with the word at the framer output
  a_slips_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    !side_q[DEPTH-1].valid |-> (out_slips == '0));

  a_slips_bound :
  assert property (@(posedge clk) disable iff (!rst_n) out_slips <= SLIP_CNT_W'(2 * SYMS));

  // No slip in a locked word or next to a change of the phase source, gaps
  // included
  a_slips_pilot :
  assert property (@(posedge clk) disable iff (!rst_n) (count_out == 2'b00) |-> (out_slips == '0));

  for (genvar p = 0; p < 2; p++) begin : g_pol
    a_pol_slips_pilot :
    assert property (@(posedge clk) disable iff (!rst_n)
      side_q[ST_SLIPS-1].valid && !count_slips[p] |-> (pol_slips[p] == '0));

    // A locked word takes quadrant zero in every symbol
    a_locked_quadrant :
    assert property (@(posedge clk) disable iff (!rst_n) locked_slips[p] |-> quadrant_zero[p]);
  end

endmodule

bind bmj_bps bmj_bps_chk #(
    .SYMBOLS (SYMBOLS),
    .ST_SLIPS(ST_UNWRAP)
) u_bps_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_side       (in_side),
    .out_side      (out_side),
    .in_pilot_info (in_pilot_info),
    .out_pilot_info(out_pilot_info),
    .grad_valid    (out_grad.valid),
    .out_slips     (out_slips),
    .pol_slips     (slips_s24),
    .pol_quadrant  (quadrant_s24)
);
