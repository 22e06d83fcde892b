// ============================================================================
// bmj_ted_chk.sv
// Assertions on the timing-error detector
// ============================================================================

module bmj_ted_chk
  import bmj_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    // Only the timing enables of the configuration are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input ch_cfg_t                   cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      in_first,
    input logic signed [   MU_W-1:0] out_mu,
    input logic        [SYNTH_W-1:0] out_synth_word
);

  // The clock count is reset with the unit, so every property below looks
  // only at clocks after the reset ended
  int unsigned cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q <= 0;
    end else if (cycles_q < 2) begin
      cycles_q <= cycles_q + 1;
    end
  end

  // The word is mid-scale in reset. It is checked from the second clock of a
  // reset, because at power-up the flops hold random values until the first
  // clock edge inside reset.
  synth_mid_in_reset :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> (out_synth_word == SYNTH_MID))
  else $error("synthesizer word not mid-scale around reset");

  mu_at_boundary :
  assert property (@(posedge clk) (cycles_q >= 1 && $changed(out_mu)) |-> $past(in_first))
  else $error("mu changed away from a block boundary");

  mu_zero_without_feed_forward :
  assert property (@(posedge clk) (cycles_q >= 1 && $past(
      in_first && !cfg.ted_ff_en
  )) |-> (out_mu == '0))
  else $error("mu not zero with feed-forward off");

  word_held_with_loop_off :
  assert property (@(posedge clk) (cycles_q >= 2 && $past(
      !cfg.ted_loop_en, 2
  )) |-> $stable(
      out_synth_word
  ))
  else $error("synthesizer word moved with the loop off");

endmodule

bind bmj_ted bmj_ted_chk u_ted_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg           (cfg),
    .in_first      (in_first),
    .out_mu        (out_mu),
    .out_synth_word(out_synth_word)
);
