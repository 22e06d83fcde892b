// ============================================================================
// bmj_mimo_taps.sv
// Tap registers, block update, polarization guard
// ============================================================================

module bmj_mimo_taps
  import bmj_pkg::*;
  import bmj_mimo_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_clear,    // drop updates in flight
    input  logic              in_load,     // centre spikes
    input  logic              in_hold,     // no update write this clock
    input  logic              in_update,
    // Step, apply and guard of the period tag are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  grad_tag_t         in_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  grad_bank_t        in_sum,
    output tap_bank_t         out_taps,
    output logic       [15:0] out_updates
);

  localparam int UPDATES_W = 16;
  localparam int STATUS_DELAY = D_UPD - LAT_GRAD_RET - 11;  // tap write to output word
  localparam int WIDE_W = GRAD_ACC_W + 1;
  localparam int TAP_MAX = (1 << (TAP_ACC_W - 1)) - 1;
  localparam int TAP_MIN = -(1 << (TAP_ACC_W - 1));

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [TAP_ACC_W-1:0] tap_value_t;

  function automatic tap_value_t saturate(input wide_t value);
    if (value > wide_t'(TAP_MAX)) begin
      return tap_value_t'(TAP_MAX);
    end else if (value < wide_t'(TAP_MIN)) begin
      return tap_value_t'(TAP_MIN);
    end
    return value[TAP_ACC_W-1:0];
  endfunction

  function automatic tap_value_t negate(input tap_value_t value);
    return (value == tap_value_t'(TAP_MIN)) ? tap_value_t'(TAP_MAX) : -value;
  endfunction

  function automatic tap_acc_t spike(input int path, input int k);
    tap_acc_t value;
    value = '0;
    if ((path == 0 || path == PATHS - 1) && k == TAP_CENTER) begin
      value.re = tap_value_t'(TAP_INIT) <<< TAP_EXTRA;
    end
    return value;
  endfunction

  tap_acc_bank_t                 taps_q;
  wide_t                         step_re_s1  [PATHS][TAPS];
  wide_t                         step_im_s1  [PATHS][TAPS];
  tap_acc_bank_t                 taps_new_s2;
  logic                          update_s1;
  logic                          apply_s1;
  logic                          guard_s1;
  logic                          update_s2;
  logic                          apply_s2;
  logic                          guard_s2;
  logic          [UPDATES_W-1:0] landed_q;
  logic                          write_taps;

  // --------------------------------------------------------------------------
  // New taps, h + 2^-step * sum
  // --------------------------------------------------------------------------
  // The shift by the period's step gets its own stage, so the add and the
  // saturation start from a flop
  always_ff @(posedge clk) begin
    for (int path = 0; path < PATHS; path++) begin
      for (int k = 0; k < TAPS; k++) begin
        step_re_s1[path][k] <= wide_t'(in_sum[path][k].re) >>> in_tag.step;
        step_im_s1[path][k] <= wide_t'(in_sum[path][k].im) >>> in_tag.step;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int path = 0; path < PATHS; path++) begin
      for (int k = 0; k < TAPS; k++) begin
        taps_new_s2[path][k].re <= saturate(wide_t'(taps_q[path][k].re) + step_re_s1[path][k]);
        taps_new_s2[path][k].im <= saturate(wide_t'(taps_q[path][k].im) + step_im_s1[path][k]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_s1 <= 1'b0;
      apply_s1  <= 1'b0;
      guard_s1  <= 1'b0;
      update_s2 <= 1'b0;
      apply_s2  <= 1'b0;
      guard_s2  <= 1'b0;
    end else if (in_clear) begin
      update_s1 <= 1'b0;
      apply_s1  <= 1'b0;
      guard_s1  <= 1'b0;
      update_s2 <= 1'b0;
      apply_s2  <= 1'b0;
      guard_s2  <= 1'b0;
    end else begin
      update_s1 <= in_update;
      apply_s1  <= in_tag.apply;
      guard_s1  <= in_tag.guard;
      update_s2 <= update_s1;
      apply_s2  <= apply_s1;
      guard_s2  <= guard_s1;
    end
  end

  // --------------------------------------------------------------------------
  // Tap registers
  // --------------------------------------------------------------------------
  assign write_taps = update_s2 && apply_s2 && !in_hold;

  // The guard writes Y as the conjugate time reverse of the new X row, so
  // yy[k] = conj(xx[14-k]) and yx[k] = -conj(xy[14-k])
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int path = 0; path < PATHS; path++) begin
        for (int k = 0; k < TAPS; k++) begin
          taps_q[path][k] <= spike(path, k);
        end
      end
    end else if (in_load) begin
      for (int path = 0; path < PATHS; path++) begin
        for (int k = 0; k < TAPS; k++) begin
          taps_q[path][k] <= spike(path, k);
        end
      end
    end else if (write_taps) begin
      taps_q[0] <= taps_new_s2[0];
      taps_q[1] <= taps_new_s2[1];
      if (guard_s2) begin
        for (int k = 0; k < TAPS; k++) begin
          taps_q[2][k].re <= negate(taps_new_s2[1][TAPS-1-k].re);
          taps_q[2][k].im <= taps_new_s2[1][TAPS-1-k].im;
          taps_q[3][k].re <= taps_new_s2[0][TAPS-1-k].re;
          taps_q[3][k].im <= negate(taps_new_s2[0][TAPS-1-k].im);
        end
      end else begin
        taps_q[2] <= taps_new_s2[2];
        taps_q[3] <= taps_new_s2[3];
      end
    end
  end

  always_comb begin
    for (int path = 0; path < PATHS; path++) begin
      for (int k = 0; k < TAPS; k++) begin
        out_taps[path][k].re = taps_q[path][k].re[TAP_ACC_W-1-:TAP_W];
        out_taps[path][k].im = taps_q[path][k].im[TAP_ACC_W-1-:TAP_W];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Landed update count, aligned to the first output word using the taps
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_q <= '0;
    end else if (in_load) begin
      landed_q <= '0;
    end else if (write_taps && landed_q != '1) begin
      landed_q <= landed_q + 1'b1;
    end
  end

  bmj_delay_ctl #(
      .WIDTH (UPDATES_W),
      .STAGES(STATUS_DELAY)
  ) u_status_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (landed_q),
      .out_data(out_updates)
  );

endmodule
