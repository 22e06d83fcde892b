// ============================================================================
// bmj_mimo_error.sv
// CMA, radius-directed and decision-directed symbol errors
// ============================================================================

module bmj_mimo_error
  import bmj_pkg::*;
  import bmj_mimo_pkg::*;
#(
    parameter int UPDATE_SYMBOLS = GRAD_SYMS
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_clear,
    input  logic      [   RADIUS_IN_W-1:0] in_radius,    // CMA radius of 16QAM, with in_grad
    input  grad_tag_t                      in_tag,       // two clocks ahead of in_grad
    input  cpx_t      [UPDATE_SYMBOLS-1:0] in_out_x,
    input  cpx_t      [UPDATE_SYMBOLS-1:0] in_out_y,
    // A reduced width reads only every RETURN_STEP-th returned symbol
    /* verilator lint_off UNUSEDSIGNAL */
    input  grad_ret_t                      in_grad,
    /* verilator lint_on UNUSEDSIGNAL */
    output grad_tag_t                      out_tag,
    output cpx_t      [UPDATE_SYMBOLS-1:0] out_error_x,
    output cpx_t      [UPDATE_SYMBOLS-1:0] out_error_y
);

  localparam int STAGES = 6;
  localparam int SYMS_BOTH = POLS * UPDATE_SYMBOLS;
  localparam int RETURN_STEP = GRAD_SYMS / UPDATE_SYMBOLS;
  localparam int SQUARE_W = PROD_W + 1;
  localparam int RADIUS_W = RADIUS_IN_W + 2;
  localparam int ERROR_W = PROD_W + 2;
  localparam int SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1;
  localparam int SAMPLE_MIN = -(1 << (SAMPLE_W - 1));
  localparam int QUARTER_W = PHASE_BITS - 2;
  localparam int PHASE_DROP = PHASE_W - PHASE_BITS;

  typedef logic signed [PROD_W-1:0] product_t;
  typedef logic signed [ERROR_W-1:0] wide_t;

  function automatic logic signed [SAMPLE_W-1:0] saturate(input wide_t value);
    if (value > wide_t'(SAMPLE_MAX)) begin
      return SAMPLE_W'(SAMPLE_MAX);
    end else if (value < wide_t'(SAMPLE_MIN)) begin
      return SAMPLE_W'(SAMPLE_MIN);
    end
    return value[SAMPLE_W-1:0];
  endfunction

  function automatic logic [MAG_W-1:0] clamp_power(input product_t square_re,
                                                   input product_t square_im);
    logic [SQUARE_W-1:0] power;
    power = (SQUARE_W'(unsigned'(square_re)) + SQUARE_W'(unsigned'(square_im))) >>
        (2 * $clog2(SYM_UNIT) - RADIUS_FRAC);
    return (power > SQUARE_W'(MAG_CLAMP)) ? MAG_W'(MAG_CLAMP) : power[MAG_W-1:0];
  endfunction

  // CMA modulus in CMA, nearest 16QAM ring in RDE, unit radius for QPSK
  function automatic logic signed [RADIUS_W-1:0] radius_error(
      input eq_mode_e mode, input mod_e modulation, input logic [RADIUS_IN_W-1:0] cma_radius,
      input logic [MAG_W-1:0] magnitude);
    logic [RADIUS_W-1:0] radius;
    if (modulation == MOD_QPSK) begin
      radius = RADIUS_W'(R2_QPSK);
    end else if (mode == EQ_CMA) begin
      radius = RADIUS_W'(cma_radius);
    end else if (magnitude < MAG_W'(R2_EDGE_LOW)) begin
      radius = RADIUS_W'(R2_RING_INNER);
    end else if (magnitude < MAG_W'(R2_EDGE_HIGH)) begin
      radius = RADIUS_W'(R2_RING_MIDDLE);
    end else begin
      radius = RADIUS_W'(R2_RING_OUTER);
    end
    return signed'(radius) - signed'({1'b0, magnitude});
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] round_shift(input wide_t value, input int shift);
    return saturate((value + (wide_t'(1) <<< (shift - 1))) >>> shift);
  endfunction

  // --------------------------------------------------------------------------
  // Tag and output pipeline, stages 1 to 6
  // --------------------------------------------------------------------------
  grad_tag_t [STAGES-1:0] tag_q;
  cpx_t out_q[STAGES-1][SYMS_BOTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else if (in_clear) begin
      tag_q <= '0;
    end else begin
      tag_q[0] <= in_tag;
      for (int s = 1; s < STAGES; s++) begin
        tag_q[s] <= tag_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < UPDATE_SYMBOLS; g++) begin
      out_q[0][g]                <= in_out_x[g];
      out_q[0][UPDATE_SYMBOLS+g] <= in_out_y[g];
    end
    for (int s = 1; s < STAGES - 1; s++) begin
      out_q[s] <= out_q[s-1];
    end
  end

  // --------------------------------------------------------------------------
  // Modulus errors from the output alone
  // --------------------------------------------------------------------------
  product_t                   square_re_s1    [SYMS_BOTH];
  product_t                   square_im_s1    [SYMS_BOTH];
  logic        [   MAG_W-1:0] magnitude_s2    [SYMS_BOTH];
  logic signed [RADIUS_W-1:0] radius_error_s3 [SYMS_BOTH];
  product_t                   scaled_re_s4    [SYMS_BOTH];
  product_t                   scaled_im_s4    [SYMS_BOTH];
  cpx_t                       modulus_error_s5[SYMS_BOTH];

  cpx_t                       symbol_s0       [SYMS_BOTH];

  always_comb begin
    for (int g = 0; g < UPDATE_SYMBOLS; g++) begin
      symbol_s0[g]                = in_out_x[g];
      symbol_s0[UPDATE_SYMBOLS+g] = in_out_y[g];
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < SYMS_BOTH; n++) begin
      square_re_s1[n] <= symbol_s0[n].re * symbol_s0[n].re;
      square_im_s1[n] <= symbol_s0[n].im * symbol_s0[n].im;
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < SYMS_BOTH; n++) begin
      magnitude_s2[n] <= clamp_power(square_re_s1[n], square_im_s1[n]);
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < SYMS_BOTH; n++) begin
      radius_error_s3[n] <=
          radius_error(tag_q[1].mode, tag_q[1].modulation, in_radius, magnitude_s2[n]);
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < SYMS_BOTH; n++) begin
      scaled_re_s4[n] <= out_q[2][n].re * radius_error_s3[n];
      scaled_im_s4[n] <= out_q[2][n].im * radius_error_s3[n];
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < SYMS_BOTH; n++) begin
      modulus_error_s5[n].re <= round_shift(wide_t'(scaled_re_s4[n]), RADIUS_FRAC);
      modulus_error_s5[n].im <= round_shift(wide_t'(scaled_im_s4[n]), RADIUS_FRAC);
    end
  end

  // --------------------------------------------------------------------------
  // Decision error, e = d * exp(+j theta) - y
  // --------------------------------------------------------------------------
  logic signed [  SAMPLE_W-1:0] cos_s3          [SYMS_BOTH];
  logic signed [  SAMPLE_W-1:0] sin_s3          [SYMS_BOTH];
  cpx_t                         decision_s3     [SYMS_BOTH];
  logic                         return_valid_s3;
  product_t                     rot_rc_s4       [SYMS_BOTH];
  product_t                     rot_is_s4       [SYMS_BOTH];
  product_t                     rot_rs_s4       [SYMS_BOTH];
  product_t                     rot_ic_s4       [SYMS_BOTH];
  logic                         return_valid_s4;
  cpx_t                         target_s5       [SYMS_BOTH];
  logic                         return_valid_s5;

  logic        [PHASE_BITS-1:0] table_phase     [SYMS_BOTH];
  logic        [ QUARTER_W-1:0] table_address   [SYMS_BOTH];
  logic        [  SAMPLE_W-2:0] table_cos       [SYMS_BOTH];
  logic        [  SAMPLE_W-2:0] table_sin       [SYMS_BOTH];

  for (genvar n = 0; n < SYMS_BOTH; n++) begin : g_table
    localparam int RETURNED = (n % UPDATE_SYMBOLS) * RETURN_STEP;
    theta_t theta;
    assign theta = (n < UPDATE_SYMBOLS) ? in_grad.theta_x[RETURNED] : in_grad.theta_y[RETURNED];
    assign table_phase[n] = PHASE_BITS'((theta + PHASE_W'(1 << (PHASE_DROP - 1))) >> PHASE_DROP);
    assign table_address[n] = table_phase[n][QUARTER_W-1:0];

    bmj_sincos_rom u_rom (
        .in_address(table_address[n]),
        .out_cos   (table_cos[n]),
        .out_sin   (table_sin[n])
    );
  end

  // Quadrant fold
  logic signed [SAMPLE_W-1:0] cos_s2     [SYMS_BOTH];
  logic signed [SAMPLE_W-1:0] sin_s2     [SYMS_BOTH];
  cpx_t                       decision_s2[SYMS_BOTH];

  always_comb begin
    for (int n = 0; n < SYMS_BOTH; n++) begin
      unique case (table_phase[n][PHASE_BITS-1-:2])
        2'd0: begin
          cos_s2[n] = signed'({1'b0, table_cos[n]});
          sin_s2[n] = signed'({1'b0, table_sin[n]});
        end
        2'd1: begin
          cos_s2[n] = -signed'({1'b0, table_sin[n]});
          sin_s2[n] = signed'({1'b0, table_cos[n]});
        end
        2'd2: begin
          cos_s2[n] = -signed'({1'b0, table_cos[n]});
          sin_s2[n] = -signed'({1'b0, table_sin[n]});
        end
        default: begin
          cos_s2[n] = signed'({1'b0, table_sin[n]});
          sin_s2[n] = -signed'({1'b0, table_cos[n]});
        end
      endcase
      decision_s2[n] = (n < UPDATE_SYMBOLS) ? in_grad.dec_x[(n%UPDATE_SYMBOLS)*RETURN_STEP]
          : in_grad.dec_y[(n%UPDATE_SYMBOLS)*RETURN_STEP];
    end
  end

  always_ff @(posedge clk) begin
    cos_s3          <= cos_s2;
    sin_s3          <= sin_s2;
    decision_s3     <= decision_s2;
    return_valid_s3 <= in_grad.valid;
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < SYMS_BOTH; n++) begin
      rot_rc_s4[n] <= decision_s3[n].re * cos_s3[n];
      rot_is_s4[n] <= decision_s3[n].im * sin_s3[n];
      rot_rs_s4[n] <= decision_s3[n].re * sin_s3[n];
      rot_ic_s4[n] <= decision_s3[n].im * cos_s3[n];
    end
    return_valid_s4 <= return_valid_s3;
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < SYMS_BOTH; n++) begin
      target_s5[n].re <= round_shift(wide_t'(rot_rc_s4[n]) - wide_t'(rot_is_s4[n]), COEF_FRAC);
      target_s5[n].im <= round_shift(wide_t'(rot_rs_s4[n]) + wide_t'(rot_ic_s4[n]), COEF_FRAC);
    end
    return_valid_s5 <= return_valid_s4;
  end

  // --------------------------------------------------------------------------
  // Error select
  // --------------------------------------------------------------------------
  cpx_t error_s5[SYMS_BOTH];

  always_comb begin
    for (int n = 0; n < SYMS_BOTH; n++) begin
      if (!tag_q[STAGES-2].valid) begin
        error_s5[n] = '0;
      end else if (tag_q[STAGES-2].mode == EQ_DD) begin
        error_s5[n].re = return_valid_s5 ?
            saturate(wide_t'(target_s5[n].re) - wide_t'(out_q[STAGES-2][n].re)) : '0;
        error_s5[n].im = return_valid_s5 ?
            saturate(wide_t'(target_s5[n].im) - wide_t'(out_q[STAGES-2][n].im)) : '0;
      end else begin
        error_s5[n] = modulus_error_s5[n];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < UPDATE_SYMBOLS; g++) begin
      out_error_x[g] <= error_s5[g];
      out_error_y[g] <= error_s5[UPDATE_SYMBOLS+g];
    end
  end

  assign out_tag = tag_q[STAGES-1];

endmodule
