// ============================================================================
// bmj_mimo_grad_delay.sv
// Holds gradient symbols until their carrier return
// ============================================================================

module bmj_mimo_grad_delay
  import bmj_pkg::*;
  import bmj_mimo_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_clear,
    input  grad_tag_t                    in_tag,
    input  cpx_t         [GRAD_SYMS-1:0] in_out_x,
    input  cpx_t         [GRAD_SYMS-1:0] in_out_y,
    input  grad_window_t                 in_window_x,
    input  grad_window_t                 in_window_y,
    output grad_tag_t                    out_tag,
    output cpx_t         [GRAD_SYMS-1:0] out_out_x,
    output cpx_t         [GRAD_SYMS-1:0] out_out_y,
    output grad_window_t                 out_window_x,
    output grad_window_t                 out_window_y
);

  // --------------------------------------------------------------------------
  // Tags, cleared by a reinit
  // --------------------------------------------------------------------------
  grad_tag_t [DELAY_TO_ERROR-1:0] tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else if (in_clear) begin
      tag_q <= '0;
    end else begin
      tag_q[0] <= in_tag;
      for (int s = 1; s < DELAY_TO_ERROR; s++) begin
        tag_q[s] <= tag_q[s-1];
      end
    end
  end

  assign out_tag = tag_q[DELAY_TO_ERROR-1];

  // --------------------------------------------------------------------------
  // Outputs of the gradient symbols
  // --------------------------------------------------------------------------
  cpx_t [DELAY_TO_ERROR-1:0][GRAD_SYMS-1:0] out_x_q;
  cpx_t [DELAY_TO_ERROR-1:0][GRAD_SYMS-1:0] out_y_q;

  always_ff @(posedge clk) begin
    out_x_q[0] <= in_out_x;
    out_y_q[0] <= in_out_y;
    for (int s = 1; s < DELAY_TO_ERROR; s++) begin
      out_x_q[s] <= out_x_q[s-1];
      out_y_q[s] <= out_y_q[s-1];
    end
  end

  assign out_out_x = out_x_q[DELAY_TO_ERROR-1];
  assign out_out_y = out_y_q[DELAY_TO_ERROR-1];

  // --------------------------------------------------------------------------
  // Input windows
  // --------------------------------------------------------------------------
  grad_window_t [WIN_STAGES-1:0] window_x_q;
  grad_window_t [WIN_STAGES-1:0] window_y_q;

  always_ff @(posedge clk) begin
    window_x_q[0] <= in_window_x;
    window_y_q[0] <= in_window_y;
    for (int s = 1; s < WIN_STAGES; s++) begin
      window_x_q[s] <= window_x_q[s-1];
      window_y_q[s] <= window_y_q[s-1];
    end
  end

  assign out_window_x = window_x_q[WIN_STAGES-1];
  assign out_window_y = window_y_q[WIN_STAGES-1];

endmodule
