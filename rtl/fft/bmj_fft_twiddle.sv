// ============================================================================
// bmj_fft_twiddle.sv
// Twiddle multiply between radix-2^2 pairs
// ============================================================================

module bmj_fft_twiddle
  import bmj_fft_pkg::*;
#(
    parameter int POINTS  = 1024,
    parameter int LANES   = 256,
    parameter int PAIR    = 0,
    parameter bit INVERSE = 1'b0
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  fft_tag_t                  in_tag,
    // Only first is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  fft_select_t               in_select,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bmj_pkg::cpx_t [LANES-1:0] in_data,
    output fft_tag_t                  out_tag,
    output fft_select_t               out_select,
    output bmj_pkg::cpx_t [LANES-1:0] out_data
);

  localparam int CLOCKS = POINTS / LANES;
  localparam int LOG2_GROUP = log2_int(POINTS) - 2 * PAIR;
  // Groups wider than a word make the twiddle depend on the block phase
  localparam int ROM_CLOCKS = (LOG2_GROUP > log2_int(LANES)) ? CLOCKS : 1;
  localparam int PHASE_BITS = (ROM_CLOCKS > 1) ? log2_int(ROM_CLOCKS) : 1;

  typedef struct packed {
    logic signed [PROD_W-1:0] re_re;
    logic signed [PROD_W-1:0] im_im;
    logic signed [PROD_W-1:0] re_im;
    logic signed [PROD_W-1:0] im_re;
  } products_t;

  // ----------------------------------------------------------------------------
  // Block phase
  // ----------------------------------------------------------------------------
  logic [PHASE_BITS-1:0] rom_phase_s0;

  if (ROM_CLOCKS > 1) begin : g_phase
    logic [PHASE_BITS-1:0] rom_count_q;
    logic [PHASE_BITS-1:0] rom_count_s0;
    logic [PHASE_BITS-1:0] rom_phase_q;

    assign rom_count_s0 = in_tag.first ? '0 : rom_count_q;
    assign rom_phase_s0 = in_select.first ? '0 : rom_phase_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rom_count_q <= '0;
      end else begin
        rom_count_q <= rom_count_s0 + PHASE_BITS'(1);
      end
    end

    // The table reads a copy of the count without reset, because a clear pin
    // at its head would start a full-period path into the products. The copy
    // leads the count by one in reset and matches it from the first clock
    // edge after, so only a word that entered in reset sees the lead.
    always_ff @(posedge clk) begin
      rom_phase_q <= rom_count_s0 + PHASE_BITS'(1);
    end
  end else begin : g_no_phase
    assign rom_phase_s0 = '0;
  end

  // ----------------------------------------------------------------------------
  // Products
  // ----------------------------------------------------------------------------
  twiddle_t  [             LANES-1:0] mult_factor_s0;
  products_t [             LANES-1:0] mult_sum_prod_s1;
  logic                               mult_sum_first_s1;
  logic      [bmj_pkg::LOG2N_MAX-1:0] mult_sum_shift_s1;

  // Constant table per lane, one entry per block phase
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      mult_factor_s0[lane] = '0;
      for (int phase = 0; phase < ROM_CLOCKS; phase++) begin
        if (32'(rom_phase_s0) == phase) begin
          mult_factor_s0[lane] = twiddle_factor(POINTS, PAIR, INVERSE, phase * LANES + lane);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      mult_sum_prod_s1[lane].re_re <= in_data[lane].re * mult_factor_s0[lane].re;
      mult_sum_prod_s1[lane].im_im <= in_data[lane].im * mult_factor_s0[lane].im;
      mult_sum_prod_s1[lane].re_im <= in_data[lane].re * mult_factor_s0[lane].im;
      mult_sum_prod_s1[lane].im_re <= in_data[lane].im * mult_factor_s0[lane].re;
    end
  end

  // Only the first marks are reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mult_sum_first_s1 <= 1'b0;
    end else begin
      mult_sum_first_s1 <= in_tag.first;
    end
  end

  always_ff @(posedge clk) begin
    mult_sum_shift_s1 <= in_tag.shift;
  end

  // Saturation marks have no reset, because they head the OR across the
  // lanes, and they are kept apart from the reset marks. Only words that
  // entered before a reset ended can carry a stale mark, and no block flag
  // takes those in.
  (* keep *) logic mult_sum_ovf_s1;

  always_ff @(posedge clk) begin
    mult_sum_ovf_s1 <= in_tag.ovf;
  end

  // ----------------------------------------------------------------------------
  // Sums, rounding and saturation
  // ----------------------------------------------------------------------------
  bmj_pkg::cpx_t [LANES-1:0] sum_out_data_s1;
  logic          [LANES-1:0] sum_lane_sat_s1;

  always_comb begin
    scaled_t result;
    result = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      result = twiddle_scale(
        DOT_W'(mult_sum_prod_s1[lane].re_re) - DOT_W'(mult_sum_prod_s1[lane].im_im),
        DOT_W'(mult_sum_prod_s1[lane].re_im) + DOT_W'(mult_sum_prod_s1[lane].im_re)
      );
      sum_out_data_s1[lane] = result.value;
      sum_lane_sat_s1[lane] = result.saturated;
    end
  end

  always_ff @(posedge clk) begin
    out_data <= sum_out_data_s1;
  end

  logic sum_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_first_q <= 1'b0;
    end else begin
      sum_first_q <= mult_sum_first_s1;
    end
  end

  (* keep *) logic sum_ovf_q;

  always_ff @(posedge clk) begin
    sum_ovf_q <= mult_sum_ovf_s1 | (|sum_lane_sat_s1);
  end

  // The first mark of the copy loads from the reset mark, so it is clear from
  // the first clock of a reset. It is kept, or synthesis joins it with the
  // reset mark. The next stage takes its schedule from the copy.
  (* keep *) fft_select_t sum_select_q;

  always_ff @(posedge clk) begin
    sum_select_q.first <= mult_sum_first_s1;
    sum_select_q.shift <= mult_sum_shift_s1;
  end

  assign out_select = sum_select_q;

  always_comb begin
    out_tag.first = sum_first_q;
    out_tag.ovf   = sum_ovf_q;
    out_tag.shift = sum_select_q.shift;
  end

endmodule
