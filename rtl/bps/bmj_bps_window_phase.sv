// ============================================================================
// bmj_bps_window_phase.sv
// Sliding window sums of one test phase
// ============================================================================

// The window of symbol i is G(i + W) - G(i - W - 1), where G is a running
// sum over all symbols taken modulo 2**SUM_W. The modulus is larger than any
// window, so the difference is exact. Words n - 1 and n + 1 supply the
// symbols that lie outside word n, so SYMBOLS must be larger than the
// largest half-window.
module bmj_bps_window_phase
  import bmj_pkg::*;
#(
    parameter int SYMBOLS = SYMS,
    parameter int DIST_W  = 17,
    parameter int SUM_W   = 22
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [       3:0] cfg_half_window,
    input  logic [DIST_W-1:0] in_dist        [SYMBOLS],
    // One clock behind the distances
    input  logic              in_valid,
    output logic [ SUM_W-1:0] out_sum        [SYMBOLS]
);

  localparam int WMAX = BPS_W_MAX;
  localparam int SPAN = SYMBOLS + 2 * WMAX + 1;
  localparam int PART_W = SYMBOLS + 12;

  // The prefix sums reach back 63 symbols, the tail takes WMAX + 1 symbols
  // of the word before, and the two window shifts are built for WMAX = 15
  if ((SYMBOLS < WMAX + 1) || (SYMBOLS > 64) || (WMAX != 15)) begin : g_bad_size
    $error("bmj_bps_window_phase: SYMBOLS must be 16 to 64, with a largest half-window of 15");
  end

  // --------------------------------------------------------------------------
  // Prefix sums within the word, two levels per stage
  // --------------------------------------------------------------------------
  logic [SUM_W-1:0] prefix_s1[SYMBOLS];
  logic [SUM_W-1:0] prefix_s2[SYMBOLS];
  logic [SUM_W-1:0] prefix_s3[SYMBOLS];

  function automatic logic [SUM_W-1:0] pick(logic [SUM_W-1:0] value, int i, int distance);
    return (i >= distance) ? value : '0;
  endfunction

  always_ff @(posedge clk) begin
    for (int i = 0; i < SYMBOLS; i++) begin
      prefix_s1[i] <= SUM_W'(in_dist[i])
                    + ((i >= 1) ? SUM_W'(in_dist[(i>=1)?i-1:0]) : '0)
                    + ((i >= 2) ? SUM_W'(in_dist[(i>=2)?i-2:0]) : '0)
                    + ((i >= 3) ? SUM_W'(in_dist[(i>=3)?i-3:0]) : '0);
      prefix_s2[i] <= prefix_s1[i] + pick(
          prefix_s1[(i>=4)?i-4 : 0], i, 4
      ) + pick(
          prefix_s1[(i>=8)?i-8 : 0], i, 8
      ) + pick(
          prefix_s1[(i>=12)?i-12 : 0], i, 12
      );
      prefix_s3[i] <= prefix_s2[i] + pick(
          prefix_s2[(i>=16)?i-16 : 0], i, 16
      ) + pick(
          prefix_s2[(i>=32)?i-32 : 0], i, 32
      ) + pick(
          prefix_s2[(i>=48)?i-48 : 0], i, 48
      );
    end
  end

  // --------------------------------------------------------------------------
  // Valid marks beside the prefix sums
  // --------------------------------------------------------------------------
  logic valid_s3;

  bmj_delay_ctl #(
      .WIDTH (1),
      .STAGES(2)
  ) u_valid_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_valid),
      .out_data(valid_s3)
  );

  // --------------------------------------------------------------------------
  // Running sum
  // --------------------------------------------------------------------------
  logic [SUM_W-1:0] base_q;
  logic [SUM_W-1:0] run_s4 [SYMBOLS];
  logic [SUM_W-1:0] run_s5 [SYMBOLS];
  logic [SUM_W-1:0] tail_s6[ WMAX+1];

  // Only valid words advance the base, because after a short reset the prefix
  // sums still hold words from before it (unknown ones after power-up). Other
  // words have zero distances, so the window sums do not change.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q <= '0;
    end else if (valid_s3) begin
      base_q <= base_q + prefix_s3[SYMBOLS-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SYMBOLS; i++) begin
      run_s4[i] <= base_q + prefix_s3[i];
      run_s5[i] <= run_s4[i];
    end
    for (int k = 0; k <= WMAX; k++) begin
      tail_s6[k] <= run_s5[SYMBOLS-1-WMAX+k];
    end
  end

  // --------------------------------------------------------------------------
  // Window ends, shifted by W in two steps
  // --------------------------------------------------------------------------
  // span[k] is G at position k - WMAX - 1 of the centre word (run_s5)
  logic [SUM_W-1:0] span       [   SPAN];
  logic [SUM_W-1:0] hi_part_s6 [ PART_W];
  logic [SUM_W-1:0] lo_part_s6 [ PART_W];
  logic [SUM_W-1:0] hi_s7      [SYMBOLS];
  logic [SUM_W-1:0] lo_s7      [SYMBOLS];
  logic [      1:0] shift_low;
  logic [      1:0] shift_high;

  assign shift_low  = cfg_half_window[1:0];
  assign shift_high = cfg_half_window[3:2];

  always_comb begin
    for (int k = 0; k <= WMAX; k++) begin
      span[k] = tail_s6[k];
    end
    for (int i = 0; i < SYMBOLS; i++) begin
      span[WMAX+1+i] = run_s5[i];
    end
    for (int k = 0; k < WMAX; k++) begin
      span[WMAX+1+SYMBOLS+k] = run_s4[k];
    end
  end

  // hi(i) = span[i + W + WMAX + 1], lo(i) = span[i - W + WMAX]
  always_ff @(posedge clk) begin
    for (int k = 0; k < PART_W; k++) begin
      hi_part_s6[k] <= span[k+WMAX+1+32'(shift_low)];
      lo_part_s6[k] <= span[k+3-32'(shift_low)];
    end
    for (int i = 0; i < SYMBOLS; i++) begin
      hi_s7[i] <= hi_part_s6[i+4*32'(shift_high)];
      lo_s7[i] <= lo_part_s6[i+12-4*32'(shift_high)];
    end
  end

  // --------------------------------------------------------------------------
  // Window sums
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int i = 0; i < SYMBOLS; i++) begin
      out_sum[i] <= hi_s7[i] - lo_s7[i];
    end
  end

endmodule
