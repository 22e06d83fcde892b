// ============================================================================
// bmj_cd_chk.sv
// Bank swap and bank ownership assertions
// ============================================================================

module bmj_cd_chk (
    input logic clk,
    input logic rst_n,
    input logic in_write,
    input logic in_ready,
    input logic out_taken,
    input logic first_s0,
    input logic swap_s0,
    input logic active_q,
    input logic read_bank_s0,
    input logic out_first,
    input logic out_bank_swap
);

  // --------------------------------------------------------------------------
  // Swap only at a block boundary
  // --------------------------------------------------------------------------
  swap_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) swap_s0 |-> first_s0);

  active_changes_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(active_q) |-> $past(first_s0));

  one_bank_per_block :
  assert property (@(posedge clk) disable iff (!rst_n) !first_s0 |-> read_bank_s0 == $past(
      read_bank_s0
  ));

  swap_event_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) out_bank_swap |-> out_first);

  // --------------------------------------------------------------------------
  // Bank ownership
  // --------------------------------------------------------------------------
  write_not_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n) in_write |-> read_bank_s0 != !active_q);

  no_write_while_ready :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> !in_write);

  ready_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready && !out_taken |=> in_ready);

  taken_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) out_taken |-> in_ready);

endmodule

bind bmj_cd_mult bmj_cd_chk u_cd_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_write     (in_bank.valid),
    .in_ready     (in_ready),
    .out_taken    (out_taken),
    .first_s0     (first_s0),
    .swap_s0      (swap_s0),
    .active_q     (active_q),
    .read_bank_s0 (read_bank_s0),
    .out_first    (out_first),
    .out_bank_swap(out_bank_swap)
);
