// ============================================================================
// bmj_ch_reset.sv
// Channel reset from pin and soft-reset bit
// ============================================================================

module bmj_ch_reset (
    input  logic clk,
    input  logic rst_n,          // global, synchronized release
    input  logic in_pin_rst_n,   // channel pin, asynchronous to clk
    input  logic in_soft_reset,  // register bit, synchronous
    output logic out_rst_n,      // channel reset, from a flop
    output logic out_in_reset    // same state, active high, for shared logic
);

  logic pin_reset_rst_n_s2;
  logic reset_chan_rst_n_q;

  // The pin is synchronized on both edges, so the channel's reset always
  // comes from this flop and shared logic never sees an untimed edge
  bmj_sync_bit #(
      .STAGES   (2),
      .RESET_VAL(1'b0)
  ) u_pin_sync (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_level (in_pin_rst_n),
      .out_level(pin_reset_rst_n_s2)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_chan_rst_n_q <= 1'b0;
    end else begin
      reset_chan_rst_n_q <= pin_reset_rst_n_s2 && !in_soft_reset;
    end
  end

  assign out_rst_n    = reset_chan_rst_n_q;
  assign out_in_reset = !reset_chan_rst_n_q;

endmodule
