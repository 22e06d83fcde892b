// ============================================================================
// bmj_mimo.sv
// T/2-spaced 2x2 butterfly equalizer with block updates
// ============================================================================

module bmj_mimo
  import bmj_pkg::*;
  import bmj_mimo_pkg::*;
#(
    parameter  int SYMBOLS        = SYMS,        // symbols per clock and polarization
    parameter  int UPDATE_SYMBOLS = GRAD_SYMS,   // gradient symbols per clock
    localparam int SAMPLES        = 2 * SYMBOLS
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  ch_cfg_t                 cfg,
    input  logic                    in_reinit,
    input  cpx_t      [SAMPLES-1:0] in_x,
    input  cpx_t      [SAMPLES-1:0] in_y,
    input  side_t                   in_side,
    output cpx_t      [SYMBOLS-1:0] out_x,
    output cpx_t      [SYMBOLS-1:0] out_y,
    output side_t                   out_side,
    input  grad_ret_t               in_grad,
    output eq_mode_e                out_mode,
    output logic      [       15:0] out_updates
);

  // Reinit loads the tap registers as its own input word enters, so that word
  // is the first filtered with centre spikes. The period counter restarts one
  // clock before that word leaves.
  localparam int REINIT_RESTART = LAT_MIMO - 1;
  localparam int STRIDE = SYMBOLS / UPDATE_SYMBOLS;

  // A reduced width keeps whole filter slices, and its gradient symbols are
  // a subset of the returned ones
  if (SYMBOLS % SLICE_SYMS != 0) begin : g_bad_width
    $error("bmj_mimo: %0d symbols per clock split into no whole slices", SYMBOLS);
  end

  if (UPDATE_SYMBOLS < 1 || GRAD_SYMS % UPDATE_SYMBOLS != 0 || SYMBOLS % UPDATE_SYMBOLS != 0)
  begin : g_bad_update
    $error(
        "bmj_mimo: %0d gradient symbols do not divide %0d returned or %0d filtered",
        UPDATE_SYMBOLS,
        GRAD_SYMS,
        SYMBOLS
    );
  end

  // --------------------------------------------------------------------------
  // Sideband and reinit delay
  // --------------------------------------------------------------------------
  logic [REINIT_RESTART:1] reinit_q;
  logic                    taps_load;
  logic                    taps_hold;
  logic                    period_restart;

  bmj_delay_ctl #(
      .WIDTH ($bits(side_t)),
      .STAGES(LAT_MIMO)
  ) u_side_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_side),
      .out_data(out_side)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reinit_q <= '0;
    end else begin
      reinit_q <= {reinit_q[REINIT_RESTART-1:1], in_reinit};
    end
  end

  assign taps_load      = in_reinit;
  assign taps_hold      = in_reinit || (|reinit_q);
  assign period_restart = reinit_q[REINIT_RESTART];

  // --------------------------------------------------------------------------
  // Filter
  // --------------------------------------------------------------------------
  tap_bank_t                                filter_taps;
  cpx_t      [UPDATE_SYMBOLS-1:0][TAPS-1:0] filter_window_x;
  cpx_t      [UPDATE_SYMBOLS-1:0][TAPS-1:0] filter_window_y;

  bmj_mimo_filter #(
      .SYMBOLS       (SYMBOLS),
      .UPDATE_SYMBOLS(UPDATE_SYMBOLS)
  ) u_filter (
      .clk         (clk),
      .in_x        (in_x),
      .in_y        (in_y),
      .in_taps     (filter_taps),
      .out_x       (out_x),
      .out_y       (out_y),
      .out_window_x(filter_window_x),
      .out_window_y(filter_window_y)
  );

  // --------------------------------------------------------------------------
  // Periods and modes
  // --------------------------------------------------------------------------
  grad_tag_t ctrl_tag;

  bmj_mimo_ctrl u_ctrl (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .in_side   (out_side),
      .in_restart(period_restart),
      .out_tag   (ctrl_tag),
      .out_mode  (out_mode)
  );

  // --------------------------------------------------------------------------
  // Gradient delay
  // --------------------------------------------------------------------------
  cpx_t      [UPDATE_SYMBOLS-1:0]           grad_out_x;
  cpx_t      [UPDATE_SYMBOLS-1:0]           grad_out_y;
  grad_tag_t                                delay_tag;
  cpx_t      [UPDATE_SYMBOLS-1:0]           delay_out_x;
  cpx_t      [UPDATE_SYMBOLS-1:0]           delay_out_y;
  cpx_t      [UPDATE_SYMBOLS-1:0][TAPS-1:0] delay_window_x;
  cpx_t      [UPDATE_SYMBOLS-1:0][TAPS-1:0] delay_window_y;

  always_comb begin
    for (int g = 0; g < UPDATE_SYMBOLS; g++) begin
      grad_out_x[g] = out_x[g*STRIDE];
      grad_out_y[g] = out_y[g*STRIDE];
    end
  end

  bmj_mimo_grad_delay #(
      .UPDATE_SYMBOLS(UPDATE_SYMBOLS)
  ) u_grad_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_clear    (period_restart),
      .in_tag      (ctrl_tag),
      .in_out_x    (grad_out_x),
      .in_out_y    (grad_out_y),
      .in_window_x (filter_window_x),
      .in_window_y (filter_window_y),
      .out_tag     (delay_tag),
      .out_out_x   (delay_out_x),
      .out_out_y   (delay_out_y),
      .out_window_x(delay_window_x),
      .out_window_y(delay_window_y)
  );

  // --------------------------------------------------------------------------
  // Errors
  // --------------------------------------------------------------------------
  grad_tag_t                      error_tag;
  cpx_t      [UPDATE_SYMBOLS-1:0] error_x;
  cpx_t      [UPDATE_SYMBOLS-1:0] error_y;

  bmj_mimo_error #(
      .UPDATE_SYMBOLS(UPDATE_SYMBOLS)
  ) u_error (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_clear   (period_restart),
      .in_tag     (delay_tag),
      .in_out_x   (delay_out_x),
      .in_out_y   (delay_out_y),
      .in_grad    (in_grad),
      .out_tag    (error_tag),
      .out_error_x(error_x),
      .out_error_y(error_y)
  );

  // --------------------------------------------------------------------------
  // Gradient
  // --------------------------------------------------------------------------
  logic       gradient_update;
  grad_tag_t  gradient_tag;
  grad_bank_t gradient_sum;

  bmj_mimo_gradient #(
      .UPDATE_SYMBOLS(UPDATE_SYMBOLS)
  ) u_gradient (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_clear   (period_restart),
      .in_tag     (error_tag),
      .in_error_x (error_x),
      .in_error_y (error_y),
      .in_window_x(delay_window_x),
      .in_window_y(delay_window_y),
      .out_update (gradient_update),
      .out_tag    (gradient_tag),
      .out_sum    (gradient_sum)
  );

  // --------------------------------------------------------------------------
  // Taps
  // --------------------------------------------------------------------------
  bmj_mimo_taps u_taps (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_clear   (period_restart),
      .in_load    (taps_load),
      .in_hold    (taps_hold),
      .in_update  (gradient_update),
      .in_tag     (gradient_tag),
      .in_sum     (gradient_sum),
      .out_taps   (filter_taps),
      .out_updates(out_updates)
  );

endmodule
