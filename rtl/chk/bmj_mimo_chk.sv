// ============================================================================
// bmj_mimo_chk.sv
// Equalizer latency, return and mode assertions
// ============================================================================

// The reset is sampled by the disable clauses, and the long $past taps
// follow the unit latency and the return latency
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off TICKCOUNT */
module bmj_mimo_chk
  import bmj_pkg::*;
  import bmj_mimo_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input side_t                in_side,
    input side_t                out_side,
    input logic                 in_grad_valid,
    input eq_mode_e             out_mode,
    input logic          [15:0] out_updates,
    input eq_mode_e             ctrl_mode,
    input logic                 ctrl_period_last,
    input logic                 ctrl_restart,
    input tap_acc_bank_t        taps,
    input logic                 taps_load,
    input logic                 taps_write,
    input logic                 taps_hold
);

  localparam int WARM = LAT_MIMO + LAT_GRAD_RET;

  // Clocks since reset, saturating
  logic [7:0] warm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_q <= '0;
    end else if (warm_q != '1) begin
      warm_q <= warm_q + 1'b1;
    end
  end

  // Sidebands without the place, which the unit writes
  side_t in_side_kept;
  side_t out_side_kept;

  always_comb begin
    in_side_kept           = in_side;
    in_side_kept.grad_pos  = '0;
    out_side_kept          = out_side;
    out_side_kept.grad_pos = '0;
  end

  // --------------------------------------------------------------------------
  // Latency and carrier return
  // --------------------------------------------------------------------------
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      warm_q >= 8'(LAT_MIMO) |-> out_side_kept == $past(
      in_side_kept, LAT_MIMO
  ));

  a_return_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      warm_q >= 8'(WARM) |-> in_grad_valid == $past(
      out_side.valid, LAT_GRAD_RET
  ));

  // --------------------------------------------------------------------------
  // Places in the update period
  // --------------------------------------------------------------------------
  a_place_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      warm_q < 8'(LAT_MIMO) |-> out_side.grad_pos == '0);

  a_place_after_restart :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_restart |=> out_side.grad_pos == '0);

  a_place_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ctrl_restart |=> out_side.grad_pos == GRAD_POS_W'($past(
      out_side.grad_pos
  ) + $past(
      out_side.valid
  )));

  // --------------------------------------------------------------------------
  // Modes and updates
  // --------------------------------------------------------------------------
  a_mode_legal :
  assert property (@(posedge clk) disable iff (!rst_n) out_mode != eq_mode_e'(2'd3));

  a_mode_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_mode != $past(
      ctrl_mode
  ) |-> $past(
      ctrl_period_last || ctrl_restart
  ));

  a_updates_step :
  assert property (@(posedge clk) disable iff (!rst_n) out_updates == $past(
      out_updates
  ) || out_updates == $past(
      out_updates
  ) + 16'd1 || out_updates == '0);

  a_taps_change_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) taps != $past(
      taps
  ) |-> $past(
      taps_load || taps_write
  ));

  a_taps_held_after_reinit :
  assert property (@(posedge clk) disable iff (!rst_n) taps_hold && !taps_load |=> taps == $past(
      taps
  ));

endmodule
/* verilator lint_on TICKCOUNT */
/* verilator lint_on SYNCASYNCNET */

bind bmj_mimo bmj_mimo_chk u_mimo_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_side         (in_side),
    .out_side        (out_side),
    .in_grad_valid   (in_grad.valid),
    .out_mode        (out_mode),
    .out_updates     (out_updates),
    .ctrl_mode       (u_ctrl.mode_q),
    .ctrl_period_last(u_ctrl.period_last),
    .ctrl_restart    (u_ctrl.in_restart),
    .taps            (u_taps.taps_q),
    .taps_load       (u_taps.in_load),
    .taps_write      (u_taps.write_taps),
    .taps_hold       (u_taps.in_hold)
);
