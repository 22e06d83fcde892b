// ============================================================================
// bmj_dbp_filter.sv
// Intensity of both polarizations and its low-pass filter
// ============================================================================

module bmj_dbp_filter
  import bmj_pkg::*;
  import bmj_dbp_pkg::*;
#(
    parameter int SAMPLES     = LANES,
    parameter int TAP_SAMPLES = SAMPLES
) (
    input  logic                                             clk,
    input  cpx_t     [            SAMPLES-1:0]               in_x,
    input  cpx_t     [            SAMPLES-1:0]               in_y,
    input  logic                                             in_valid_s1,
    input  dbp_tap_t [SAMPLES/TAP_SAMPLES-1:0][DBP_TAPS-1:0] in_taps_s4,
    output logic     [            SAMPLES-1:0][     Q_W-1:0] out_q_s8,
    output logic     [            SAMPLES-1:0]               out_sat_s8
);

  localparam int COMPONENTS = 4;
  localparam int TREE_W = FILTER_W - 1;
  localparam int SHIFTED_W = FILTER_W - Q_SHIFT;
  localparam logic signed [SHIFTED_W-1:0] Q_MAX = SHIFTED_W'((1 << (Q_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] Q_MIN = -SHIFTED_W'(1 << (Q_W - 1));

  function automatic logic [SQUARE_W-1:0] square(logic signed [SAMPLE_W-1:0] value);
    return value * value;
  endfunction

  // --------------------------------------------------------------------------
  // Stage 1: squares
  // --------------------------------------------------------------------------
  logic [SAMPLES-1:0][COMPONENTS-1:0][SQUARE_W-1:0] square_s1;

  always_ff @(posedge clk) begin
    for (int n = 0; n < SAMPLES; n++) begin
      square_s1[n][0] <= square(in_x[n].re);
      square_s1[n][1] <= square(in_x[n].im);
      square_s1[n][2] <= square(in_y[n].re);
      square_s1[n][3] <= square(in_y[n].im);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: intensity, zero for a word that is not valid
  // --------------------------------------------------------------------------
  logic [SAMPLES-1:0][P_W-1:0] power_s2;

  always_ff @(posedge clk) begin
    for (int n = 0; n < SAMPLES; n++) begin
      // The bits below the intensity scale are dropped
      /* verilator lint_off UNUSEDSIGNAL */
      logic [POWER_W-1:0] power;
      /* verilator lint_on UNUSEDSIGNAL */
      power = (POWER_W'(square_s1[n][0]) + POWER_W'(square_s1[n][1]))
          + (POWER_W'(square_s1[n][2]) + POWER_W'(square_s1[n][3]));
      power_s2[n] <= in_valid_s1 ? power[POWER_W-1:P_SHIFT] : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: center word, with the next word still at stage 2
  // --------------------------------------------------------------------------
  logic [SAMPLES-1:0][P_W-1:0] power_s3;
  logic [  REACH-1:0][P_W-1:0] tail_s4;

  always_ff @(posedge clk) begin
    power_s3 <= power_s2;
    tail_s4  <= power_s3[SAMPLES-1-:REACH];
  end

  // --------------------------------------------------------------------------
  // Stage 4: symmetric pairs
  // --------------------------------------------------------------------------
  // Sample j of the span is sample j - REACH of the center word, so the span
  // holds the previous word's tail, the center word and the next word's head.
  logic [SAMPLES+2*REACH-1:0][P_W-1:0] span;
  logic [SAMPLES-1:0][P_W-1:0] center_s4;
  logic [SAMPLES-1:0][REACH-1:0][PAIR_W-1:0] pair_s4;

  assign span = {power_s2[REACH-1:0], power_s3, tail_s4};

  always_ff @(posedge clk) begin
    center_s4 <= power_s3;
    for (int n = 0; n < SAMPLES; n++) begin
      for (int k = 1; k <= REACH; k++) begin
        pair_s4[n][k-1] <= PAIR_W'(span[n+REACH-k]) + PAIR_W'(span[n+REACH+k]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 5: tap products
  // --------------------------------------------------------------------------
  logic signed [TAP_PRODUCT_W-1:0] product_s5[SAMPLES][DBP_TAPS];

  always_ff @(posedge clk) begin
    for (int n = 0; n < SAMPLES; n++) begin
      product_s5[n][0] <= in_taps_s4[n/TAP_SAMPLES][0] * $signed({2'b00, center_s4[n]});
      for (int k = 1; k <= REACH; k++) begin
        product_s5[n][k] <= in_taps_s4[n/TAP_SAMPLES][k] * $signed({1'b0, pair_s4[n][k-1]});
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stages 6 and 7: sum of the nine products
  // --------------------------------------------------------------------------
  logic signed [  TREE_W-1:0] partial_s6[SAMPLES] [3];
  logic signed [FILTER_W-1:0] filter_s7 [SAMPLES];

  always_ff @(posedge clk) begin
    for (int n = 0; n < SAMPLES; n++) begin
      partial_s6[n][0] <= (TREE_W'(product_s5[n][0]) + TREE_W'(product_s5[n][1]))
          + (TREE_W'(product_s5[n][2]) + TREE_W'(product_s5[n][3]));
      partial_s6[n][1] <= (TREE_W'(product_s5[n][4]) + TREE_W'(product_s5[n][5]))
          + (TREE_W'(product_s5[n][6]) + TREE_W'(product_s5[n][7]));
      partial_s6[n][2] <= TREE_W'(product_s5[n][8]);
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < SAMPLES; n++) begin
      filter_s7[n] <= (FILTER_W'(partial_s6[n][0]) + FILTER_W'(partial_s6[n][1]))
          + FILTER_W'(partial_s6[n][2]);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 8: scale and saturate
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int n = 0; n < SAMPLES; n++) begin
      logic signed [SHIFTED_W-1:0] shifted;
      shifted = SHIFTED_W'(filter_s7[n] >>> Q_SHIFT);
      if (shifted > Q_MAX) begin
        out_q_s8[n]   <= Q_W'(Q_MAX);
        out_sat_s8[n] <= 1'b1;
      end else if (shifted < Q_MIN) begin
        out_q_s8[n]   <= Q_W'(Q_MIN);
        out_sat_s8[n] <= 1'b1;
      end else begin
        out_q_s8[n]   <= Q_W'(shifted);
        out_sat_s8[n] <= 1'b0;
      end
    end
  end

endmodule
