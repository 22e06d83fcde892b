// ============================================================================
// bmj_adc_pol_loop.sv
// Gain and I/Q loops of one polarization
// ============================================================================

module bmj_adc_pol_loop
  import bmj_pkg::*;
#(
    parameter int SAMPLES = LANES,
    parameter int GAIN_W  = 18,
    parameter int COEF_W  = 16
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    cfg_gain_en,
    input  logic                                    cfg_iq_en,
    input  logic        [        3:0]               cfg_gain_shift,
    input  logic        [        3:0]               cfg_iq_shift,
    input  logic        [       15:0]               cfg_gain_target,
    input  logic signed [SAMPLES-1:0][SAMPLE_W-1:0] in_i,
    input  logic signed [SAMPLES-1:0][SAMPLE_W-1:0] in_q,
    input  logic                                    in_clean,
    output logic        [ GAIN_W-1:0]               out_gain,
    output logic signed [ COEF_W-1:0]               out_rho,
    output logic        [ COEF_W-1:0]               out_beta
);

  localparam int STAT_STRIDE = 4;
  localparam int STAT_TERMS = SAMPLES / STAT_STRIDE;
  localparam int STAT_LOG2 = $clog2(STAT_TERMS);
  localparam int SQ_W = 2 * SAMPLE_W;
  localparam int POWER_W = SQ_W + 2;
  localparam int POWER_SUM_W = POWER_W + STAT_LOG2;
  localparam int DIFF_SUM_W = POWER_W + STAT_LOG2;
  localparam int CROSS_SUM_W = SQ_W + STAT_LOG2;
  localparam int ERR_W = 25;
  localparam int ERR_SHIFT = 13;
  localparam int GPROD_W = GAIN_W + 1 + ERR_W;
  localparam int STATE_FRAC = 24;
  localparam int GAIN_FRAC = 10;
  localparam int COEF_FRAC = 14;
  localparam int GSTATE_W = 34;
  localparam int CSTATE_W = 28;
  localparam int WIDE_W = 48;

  // State limits, Q8.24 gain and Q.24 coefficients
  localparam logic signed [GSTATE_W-1:0] GAIN_RESET = GSTATE_W'(16 << STATE_FRAC);
  localparam logic signed [GSTATE_W-1:0] GAIN_MIN = GSTATE_W'(1 << (STATE_FRAC - 4));
  localparam logic signed [GSTATE_W-1:0] GAIN_MAX   = GSTATE_W'(((1 << GAIN_W) - 1))
      <<< (STATE_FRAC - GAIN_FRAC);
  localparam logic signed [CSTATE_W-1:0] RHO_MAX = CSTATE_W'(3 << (STATE_FRAC - 1));
  localparam logic signed [CSTATE_W-1:0] BETA_RESET = CSTATE_W'(1 << STATE_FRAC);
  localparam logic signed [CSTATE_W-1:0] BETA_MIN = CSTATE_W'(1 << (STATE_FRAC - 2));
  localparam logic signed [CSTATE_W-1:0] BETA_MAX   = CSTATE_W'(((1 << COEF_W) - 1))
      <<< (STATE_FRAC - COEF_FRAC);

  // --------------------------------------------------------------------------
  // Statistic products on samples 4m + (m mod 2)
  // --------------------------------------------------------------------------
  // The subset holds as many even as odd samples. At two samples per symbol a
  // subset of one parity would weigh one sampling phase only and bias the power.
  logic signed [STAT_TERMS-1:0][   SQ_W-1:0] square_i_s10;
  logic signed [STAT_TERMS-1:0][   SQ_W-1:0] square_q_s10;
  logic signed [STAT_TERMS-1:0][   SQ_W-1:0] cross_s10;
  logic signed [STAT_TERMS-1:0][POWER_W-1:0] power_s11;
  logic signed [STAT_TERMS-1:0][POWER_W-1:0] diff_s11;
  logic signed [STAT_TERMS-1:0][   SQ_W-1:0] cross_s11;
  logic                                      clean_s10;
  logic                                      clean_s11;

  function automatic int stat_index(input int m);
    return STAT_STRIDE * m + (m % 2);
  endfunction

  always_ff @(posedge clk) begin
    for (int m = 0; m < STAT_TERMS; m++) begin
      square_i_s10[m] <= $signed(in_i[stat_index(m)]) * $signed(in_i[stat_index(m)]);
      square_q_s10[m] <= $signed(in_q[stat_index(m)]) * $signed(in_q[stat_index(m)]);
      cross_s10[m]    <= $signed(in_i[stat_index(m)]) * $signed(in_q[stat_index(m)]);
    end
  end

  always_ff @(posedge clk) begin
    for (int m = 0; m < STAT_TERMS; m++) begin
      power_s11[m] <= POWER_W'($signed(square_i_s10[m])) + POWER_W'($signed(square_q_s10[m]));
      diff_s11[m]  <= POWER_W'($signed(square_i_s10[m])) - POWER_W'($signed(square_q_s10[m]));
    end
    cross_s11 <= cross_s10;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_s10 <= 1'b0;
      clean_s11 <= 1'b0;
    end else begin
      clean_s10 <= in_clean;
      clean_s11 <= clean_s10;
    end
  end

  // --------------------------------------------------------------------------
  // Word sums
  // --------------------------------------------------------------------------
  logic signed [POWER_SUM_W-1:0] power_sum;
  logic signed [ DIFF_SUM_W-1:0] diff_sum;
  logic signed [CROSS_SUM_W-1:0] cross_sum;
  logic                          sum_clean;

  bmj_sum_tree #(
      .TERMS(STAT_TERMS),
      .IN_W (POWER_W),
      .TAG_W(1)
  ) u_power_sum (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_terms(power_s11),
      .in_tag  (clean_s11),
      .out_sum (power_sum),
      .out_tag (sum_clean)
  );

  // The power tree carries the tag for all three sums
  /* verilator lint_off PINCONNECTEMPTY */
  bmj_sum_tree #(
      .TERMS(STAT_TERMS),
      .IN_W (POWER_W),
      .TAG_W(1)
  ) u_diff_sum (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_terms(diff_s11),
      .in_tag  (1'b0),
      .out_sum (diff_sum),
      .out_tag ()
  );

  bmj_sum_tree #(
      .TERMS(STAT_TERMS),
      .IN_W (SQ_W),
      .TAG_W(1)
  ) u_cross_sum (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_terms(cross_s11),
      .in_tag  (1'b0),
      .out_sum (cross_sum),
      .out_tag ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // --------------------------------------------------------------------------
  // Errors and steps
  // --------------------------------------------------------------------------
  logic signed [WIDE_W-1:0] power_error;
  logic signed [ ERR_W-1:0] gain_error_u1;
  logic signed [WIDE_W-1:0] rho_step_u1;
  logic signed [WIDE_W-1:0] beta_step_u1;
  logic                     clean_u1;

  // The sum covers STAT_TERMS samples, so the target is scaled to match
  assign power_error = (WIDE_W'(cfg_gain_target) <<< (10 + STAT_LOG2)) - WIDE_W'(power_sum);

  always_ff @(posedge clk) begin
    gain_error_u1 <= sat_error(power_error >>> ERR_SHIFT);
    rho_step_u1   <= WIDE_W'(cross_sum) >>> (STAT_LOG2 - 4 + 32'(cfg_iq_shift));
    beta_step_u1  <= WIDE_W'(diff_sum) >>> (STAT_LOG2 - 3 + 32'(cfg_iq_shift));
  end

  function automatic logic signed [ERR_W-1:0] sat_error(input logic signed [WIDE_W-1:0] value);
    if (value > WIDE_W'((1 << (ERR_W - 1)) - 1)) begin
      return ERR_W'((1 << (ERR_W - 1)) - 1);
    end else if (value < -WIDE_W'(1 << (ERR_W - 1))) begin
      return ERR_W'(-(1 << (ERR_W - 1)));
    end
    return ERR_W'(value);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_u1 <= 1'b0;
    end else begin
      clean_u1 <= sum_clean;
    end
  end

  // --------------------------------------------------------------------------
  // Reset mark
  // --------------------------------------------------------------------------
  // Set by the reset and cleared at the first clock edge after it. The
  // registers without reset below load their reset values while it is set,
  // so they hold them from that edge on even if the clock stopped in reset.
  (* keep *) logic reset_mark_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_mark_q <= 1'b1;
    end else begin
      reset_mark_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // I/Q state update
  // --------------------------------------------------------------------------
  // The updates and the datapath values read copies of the states without
  // reset, so that no clear pin heads an adder or a product. Each copy loads
  // what its state loads in every clock after the reset mark has cleared.
  logic signed [CSTATE_W-1:0] rho_state_q;
  logic signed [CSTATE_W-1:0] beta_state_q;
  logic signed [  WIDE_W-1:0] rho_next;
  logic signed [  WIDE_W-1:0] beta_next;
  logic signed [CSTATE_W-1:0] rho_load;
  logic signed [CSTATE_W-1:0] beta_load;

  (* keep *)logic signed [CSTATE_W-1:0] rho_copy_q;
  (* keep *)logic signed [CSTATE_W-1:0] beta_copy_q;

  assign rho_next  = WIDE_W'(rho_copy_q) + rho_step_u1;
  assign beta_next = WIDE_W'(beta_copy_q) + beta_step_u1;

  always_comb begin
    rho_load  = rho_state_q;
    beta_load = beta_state_q;
    if (clean_u1 && cfg_iq_en) begin
      rho_load  = clamp_coef(rho_next, -RHO_MAX, RHO_MAX);
      beta_load = clamp_coef(beta_next, BETA_MIN, BETA_MAX);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rho_state_q  <= '0;
      beta_state_q <= BETA_RESET;
    end else begin
      rho_state_q  <= rho_load;
      beta_state_q <= beta_load;
    end
  end

  always_ff @(posedge clk) begin
    if (reset_mark_q) begin
      rho_copy_q  <= '0;
      beta_copy_q <= BETA_RESET;
    end else begin
      rho_copy_q  <= rho_load;
      beta_copy_q <= beta_load;
    end
  end

  function automatic logic signed [CSTATE_W-1:0] clamp_coef(input logic signed [WIDE_W-1:0] value,
                                                            input logic signed [CSTATE_W-1:0] low,
                                                            input logic signed [CSTATE_W-1:0] high);
    if (value > WIDE_W'(high)) begin
      return high;
    end else if (value < WIDE_W'(low)) begin
      return low;
    end
    return CSTATE_W'(value);
  endfunction

  // --------------------------------------------------------------------------
  // Gain state update, g += g * err * 2^-shift
  // --------------------------------------------------------------------------
  logic signed [ GPROD_W-1:0] gain_prod_u2;
  logic                       clean_u2;
  logic signed [  WIDE_W-1:0] gain_step_u3;
  logic                       clean_u3;
  logic signed [GSTATE_W-1:0] gain_state_q;
  logic signed [  WIDE_W-1:0] gain_next;
  logic signed [GSTATE_W-1:0] gain_load;

  (* keep *)logic signed [GSTATE_W-1:0] gain_copy_q;

  always_ff @(posedge clk) begin
    gain_prod_u2 <= $signed({1'b0, out_gain}) * gain_error_u1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_u2 <= 1'b0;
    end else begin
      clean_u2 <= clean_u1;
    end
  end

  // The shift by a register field gets its own stage, so the state add and
  // clamps below start from a flop
  always_ff @(posedge clk) begin
    gain_step_u3 <= WIDE_W'(gain_prod_u2) >>> cfg_gain_shift;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_u3 <= 1'b0;
    end else begin
      clean_u3 <= clean_u2;
    end
  end

  assign gain_next = WIDE_W'(gain_copy_q) + gain_step_u3;

  always_comb begin
    gain_load = gain_state_q;
    if (clean_u3 && cfg_gain_en) begin
      if (gain_next > WIDE_W'(GAIN_MAX)) begin
        gain_load = GAIN_MAX;
      end else if (gain_next < WIDE_W'(GAIN_MIN)) begin
        gain_load = GAIN_MIN;
      end else begin
        gain_load = GSTATE_W'(gain_next);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_state_q <= GAIN_RESET;
    end else begin
      gain_state_q <= gain_load;
    end
  end

  always_ff @(posedge clk) begin
    if (reset_mark_q) begin
      gain_copy_q <= GAIN_RESET;
    end else begin
      gain_copy_q <= gain_load;
    end
  end

  // --------------------------------------------------------------------------
  // Datapath values
  // --------------------------------------------------------------------------
  // No reset, because they feed the products of every sample
  localparam int GAIN_DROP = STATE_FRAC - GAIN_FRAC;
  localparam int COEF_DROP = STATE_FRAC - COEF_FRAC;

  always_ff @(posedge clk) begin
    if (reset_mark_q) begin
      out_gain <= GAIN_W'(16 << GAIN_FRAC);
      out_rho  <= '0;
      out_beta <= COEF_W'(1 << COEF_FRAC);
    end else begin
      out_gain <= GAIN_W'((gain_copy_q + GSTATE_W'(1 << (GAIN_DROP - 1))) >>> GAIN_DROP);
      out_rho  <= COEF_W'((rho_copy_q + CSTATE_W'(1 << (COEF_DROP - 1))) >>> COEF_DROP);
      out_beta <= COEF_W'((beta_copy_q + CSTATE_W'(1 << (COEF_DROP - 1))) >>> COEF_DROP);
    end
  end

endmodule
