// ============================================================================
// bmj_mimo_filter.sv
// Butterfly FIR, 15 taps per path, decimating by two
// ============================================================================

module bmj_mimo_filter
  import bmj_pkg::*;
  import bmj_mimo_pkg::*;
#(
    parameter  int SYMBOLS        = SYMS,
    parameter  int UPDATE_SYMBOLS = GRAD_SYMS,
    localparam int SAMPLES        = 2 * SYMBOLS
) (
    input  logic                                           clk,
    input  cpx_t      [       SAMPLES-1:0]                 in_x,
    input  cpx_t      [       SAMPLES-1:0]                 in_y,
    input  tap_bank_t                                      in_taps,
    // Place of the word register's word in its update period, one copy for
    // each gradient symbol
    input  logic      [UPDATE_SYMBOLS-1:0][GRAD_POS_W-1:0] in_place_x,
    input  logic      [UPDATE_SYMBOLS-1:0][GRAD_POS_W-1:0] in_place_y,
    output cpx_t      [       SYMBOLS-1:0]                 out_x,
    output cpx_t      [       SYMBOLS-1:0]                 out_y,
    output cpx_t      [UPDATE_SYMBOLS-1:0][      TAPS-1:0] out_window_x,
    output cpx_t      [UPDATE_SYMBOLS-1:0][      TAPS-1:0] out_window_y
);

  localparam int TAIL = TAP_CENTER;  // samples of the word before
  localparam int HEAD = TAPS - TAP_CENTER - 2;  // samples of the word after
  localparam int SPAN = TAIL + SAMPLES + HEAD;
  localparam int SLICES = SYMBOLS / SLICE_SYMS;
  localparam int STRIDE = SYMBOLS / UPDATE_SYMBOLS;
  localparam int SLICE_SPAN = 2 * SLICE_SYMS + TAPS - 2;

  if (SYMBOLS % SLICE_SYMS != 0) begin : g_bad_slices
    $error("bmj_mimo_filter: %0d symbols do not split into slices of %0d", SYMBOLS, SLICE_SYMS);
  end

  // --------------------------------------------------------------------------
  // Word history
  // --------------------------------------------------------------------------
  cpx_t [SAMPLES-1:0] center_x_s0;
  cpx_t [SAMPLES-1:0] center_y_s0;
  cpx_t [   TAIL-1:0] tail_x_s0;
  cpx_t [   TAIL-1:0] tail_y_s0;

  always_ff @(posedge clk) begin
    center_x_s0 <= in_x;
    center_y_s0 <= in_y;
    tail_x_s0   <= center_x_s0[SAMPLES-1-:TAIL];
    tail_y_s0   <= center_y_s0[SAMPLES-1-:TAIL];
  end

  // --------------------------------------------------------------------------
  // Sample window, index n holds sample n - 7 of the center word
  // --------------------------------------------------------------------------
  // The head of the next word is taken straight from the input port, which
  // the Farrow drives from its output register. Registering it would cost
  // one more word of latency.
  cpx_t [SPAN-1:0] window_x_s0;
  cpx_t [SPAN-1:0] window_y_s0;

  assign window_x_s0 = {in_x[HEAD-1:0], center_x_s0, tail_x_s0};
  assign window_y_s0 = {in_y[HEAD-1:0], center_y_s0, tail_y_s0};

  // Gradient windows leave beside the products. Gradient symbol g of the
  // word at place j is output g * STRIDE + j mod STRIDE.
  cpx_t [UPDATE_SYMBOLS-1:0][UPD_WORDS-1:0][TAPS-1:0] choice_x_s0;
  cpx_t [UPDATE_SYMBOLS-1:0][UPD_WORDS-1:0][TAPS-1:0] choice_y_s0;

  always_comb begin
    for (int g = 0; g < UPDATE_SYMBOLS; g++) begin
      for (int place = 0; place < UPD_WORDS; place++) begin
        choice_x_s0[g][place] = window_x_s0[2*(g*STRIDE+place%STRIDE)+:TAPS];
        choice_y_s0[g][place] = window_y_s0[2*(g*STRIDE+place%STRIDE)+:TAPS];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < UPDATE_SYMBOLS; g++) begin
      out_window_x[g] <= choice_x_s0[g][in_place_x[g]];
      out_window_y[g] <= choice_y_s0[g][in_place_y[g]];
    end
  end

  // --------------------------------------------------------------------------
  // Slices of the output symbols
  // --------------------------------------------------------------------------
  // Each slice registers its products and its outputs, so synthesis can take
  // one slice alone and keep the others as boxes.
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    bmj_mimo_filter_slice #(
        .SYMBOLS(SLICE_SYMS)
    ) u_slice (
        .clk        (clk),
        .in_window_x(window_x_s0[2*slice*SLICE_SYMS+:SLICE_SPAN]),
        .in_window_y(window_y_s0[2*slice*SLICE_SYMS+:SLICE_SPAN]),
        .in_taps    (in_taps),
        .out_x      (out_x[slice*SLICE_SYMS+:SLICE_SYMS]),
        .out_y      (out_y[slice*SLICE_SYMS+:SLICE_SYMS])
    );
  end

endmodule
