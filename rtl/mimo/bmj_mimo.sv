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

  typedef logic [GRAD_POS_W-1:0] place_t;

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

  if (UPD_WORDS != (1 << GRAD_POS_W)) begin : g_bad_period
    $error("bmj_mimo: %0d words per update period need another place width", UPD_WORDS);
  end

  // --------------------------------------------------------------------------
  // Places in the update period
  // --------------------------------------------------------------------------
  // A word takes the count of valid words that entered before it since reset
  // or the last reinit, so an invalid word shows the place of the next valid
  // one and the word that enters with a reinit takes place 0
  place_t place_count_q;
  place_t place_in;

  assign place_in = in_reinit ? '0 : place_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_count_q <= '0;
    end else if (in_reinit || in_side.valid) begin
      place_count_q <= place_in + place_t'(in_side.valid);
    end
  end

  // Window select copies, one per gradient symbol and polarization, beside
  // the filter's word register. The copies are kept, or synthesis merges
  // them into one select of 3,840 window bits.
  (* keep *)place_t [UPDATE_SYMBOLS-1:0] place_x_s0;
  (* keep *)place_t [UPDATE_SYMBOLS-1:0] place_y_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_x_s0 <= '0;
      place_y_s0 <= '0;
    end else begin
      place_x_s0 <= {UPDATE_SYMBOLS{place_in}};
      place_y_s0 <= {UPDATE_SYMBOLS{place_in}};
    end
  end

  // --------------------------------------------------------------------------
  // Sideband and reinit delay
  // --------------------------------------------------------------------------
  side_t                    side_in;
  logic  [REINIT_RESTART:1] reinit_q;
  logic                     taps_load;
  logic                     taps_hold;
  logic                     period_restart;

  always_comb begin
    side_in          = in_side;
    side_in.grad_pos = place_in;
  end

  bmj_delay_ctl #(
      .WIDTH ($bits(side_t)),
      .STAGES(LAT_MIMO)
  ) u_side_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (side_in),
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
      .in_place_x  (place_x_s0),
      .in_place_y  (place_y_s0),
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
  cpx_t      [UPDATE_SYMBOLS-1:0]                grad_out_x;
  cpx_t      [UPDATE_SYMBOLS-1:0]                grad_out_y;
  grad_tag_t                                     delay_tag;
  cpx_t      [UPDATE_SYMBOLS-1:0]                delay_out_x;
  cpx_t      [UPDATE_SYMBOLS-1:0]                delay_out_y;
  cpx_t      [UPDATE_SYMBOLS-1:0][     TAPS-1:0] delay_window_x;
  cpx_t      [UPDATE_SYMBOLS-1:0][     TAPS-1:0] delay_window_y;

  // Gradient symbol g of the word at place j is output g * STRIDE + j mod STRIDE
  cpx_t      [UPDATE_SYMBOLS-1:0][UPD_WORDS-1:0] choice_out_x;
  cpx_t      [UPDATE_SYMBOLS-1:0][UPD_WORDS-1:0] choice_out_y;

  always_comb begin
    for (int g = 0; g < UPDATE_SYMBOLS; g++) begin
      for (int place = 0; place < UPD_WORDS; place++) begin
        choice_out_x[g][place] = out_x[g*STRIDE+place%STRIDE];
        choice_out_y[g][place] = out_y[g*STRIDE+place%STRIDE];
      end
      grad_out_x[g] = choice_out_x[g][out_side.grad_pos];
      grad_out_y[g] = choice_out_y[g][out_side.grad_pos];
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
      .in_radius  (cfg.mimo_cma_radius),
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
