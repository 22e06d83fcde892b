// ============================================================================
// bmj_mimo_grad_delay_chk.sv
// Gradient delay pointer and data assertions
// ============================================================================

// The reset is sampled by the disable clauses, and the long $past taps
// follow the two delays
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off TICKCOUNT */
module bmj_mimo_grad_delay_chk
  import bmj_pkg::*;
  import bmj_mimo_pkg::*;
#(
    parameter int UPDATE_SYMBOLS = GRAD_SYMS,
    parameter int WINDOW_ADDR_W  = 7,
    parameter int WINDOW_LEAD    = 73,
    parameter int OUT_ADDR_W     = 6,
    parameter int OUT_LEAD       = 63
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     in_clear,
    input grad_tag_t                                in_tag,
    input cpx_t      [UPDATE_SYMBOLS-1:0]           in_out_x,
    input cpx_t      [UPDATE_SYMBOLS-1:0]           in_out_y,
    input cpx_t      [UPDATE_SYMBOLS-1:0][TAPS-1:0] in_window_x,
    input cpx_t      [UPDATE_SYMBOLS-1:0][TAPS-1:0] in_window_y,
    input grad_tag_t                                out_tag,
    input cpx_t      [UPDATE_SYMBOLS-1:0]           out_out_x,
    input cpx_t      [UPDATE_SYMBOLS-1:0]           out_out_y,
    input cpx_t      [UPDATE_SYMBOLS-1:0][TAPS-1:0] out_window_x,
    input cpx_t      [UPDATE_SYMBOLS-1:0][TAPS-1:0] out_window_y,
    input logic      [ WINDOW_ADDR_W-1:0]           window_write_address,
    input logic      [ WINDOW_ADDR_W-1:0]           window_read_address,
    input logic      [    OUT_ADDR_W-1:0]           out_write_address,
    input logic      [    OUT_ADDR_W-1:0]           out_read_address
);

  // Clocks since reset, saturating
  logic [7:0] warm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_q <= '0;
    end else if (warm_q != '1) begin
      warm_q <= warm_q + 1'b1;
    end
  end

  // Clocks since reset or the last clear, saturating
  logic [7:0] tag_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_age_q <= '0;
    end else if (in_clear) begin
      tag_age_q <= '0;
    end else if (tag_age_q != '1) begin
      tag_age_q <= tag_age_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------
  a_window_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) window_read_address != window_write_address);

  a_out_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) out_read_address != out_write_address);

  a_window_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
      WINDOW_ADDR_W'(window_write_address - window_read_address) == WINDOW_ADDR_W'(WINDOW_LEAD));

  a_out_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
      OUT_ADDR_W'(out_write_address - out_read_address) == OUT_ADDR_W'(OUT_LEAD));

  a_window_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> window_write_address == WINDOW_ADDR_W'($past(
      window_write_address
  ) + 1'b1));

  a_out_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> out_write_address == OUT_ADDR_W'($past(
      out_write_address
  ) + 1'b1));

  // --------------------------------------------------------------------------
  // Delays
  // --------------------------------------------------------------------------
  // A word that entered in the last clock of reset is already written to the
  // RAM, so data is compared from one clock short of the delay
  a_window_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      warm_q >= 8'(WIN_STAGES - 1) |-> {out_window_y, out_window_x} === $past(
      {in_window_y, in_window_x}, WIN_STAGES
  ));

  a_out_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      warm_q >= 8'(DELAY_TO_ERROR - 1) |-> {out_out_y, out_out_x} === $past(
      {in_out_y, in_out_x}, DELAY_TO_ERROR
  ));

  a_tag_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_age_q < 8'(DELAY_TO_ERROR) |-> out_tag == '0);

  a_tag_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_age_q >= 8'(DELAY_TO_ERROR) |-> out_tag == $past(
      in_tag, DELAY_TO_ERROR
  ));

endmodule
/* verilator lint_on TICKCOUNT */
/* verilator lint_on SYNCASYNCNET */

bind bmj_mimo_grad_delay bmj_mimo_grad_delay_chk #(
    .UPDATE_SYMBOLS(UPDATE_SYMBOLS),
    .WINDOW_ADDR_W (WINDOW_ADDR_W),
    .WINDOW_LEAD   (WINDOW_LEAD),
    .OUT_ADDR_W    (OUT_ADDR_W),
    .OUT_LEAD      (OUT_LEAD)
) u_grad_delay_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .in_clear            (in_clear),
    .in_tag              (in_tag),
    .in_out_x            (in_out_x),
    .in_out_y            (in_out_y),
    .in_window_x         (in_window_x),
    .in_window_y         (in_window_y),
    .out_tag             (out_tag),
    .out_out_x           (out_out_x),
    .out_out_y           (out_out_y),
    .out_window_x        (out_window_x),
    .out_window_y        (out_window_y),
    .window_write_address(window_write_address_q[0]),
    .window_read_address (window_read_address_q[0]),
    .out_write_address   (out_write_address_q),
    .out_read_address    (out_read_address_q)
);
