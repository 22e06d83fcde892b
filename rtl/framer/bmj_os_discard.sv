// ============================================================================
// bmj_os_discard.sv
// Overlap-save discard, 256 samples in, 128 out
// ============================================================================

module bmj_os_discard
  import bmj_pkg::*;
  import bmj_fft_pkg::*;
#(
    parameter int POINTS = 1024
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  cpx_t  [FFT_LANES-1:0] in_x,
    input  cpx_t  [FFT_LANES-1:0] in_y,
    input  side_t                 in_side,
    output cpx_t  [    LANES-1:0] out_x,
    output cpx_t  [    LANES-1:0] out_y,
    output side_t                 out_side
);

  localparam int CLOCKS = POINTS / FFT_LANES;
  localparam int PHASE_BITS = (CLOCKS > 1) ? log2_int(CLOCKS) : 1;
  localparam int LATENCY = discard_latency(POINTS);
  localparam int AGE_MAX = discard_age_max(POINTS);
  localparam int IN_QUARTERS = FFT_LANES / QUARTER;
  localparam int OUT_QUARTERS = LANES / QUARTER;

  typedef cpx_t [QUARTER-1:0] quarter_t;

  // ----------------------------------------------------------------------------
  // Sideband
  // ----------------------------------------------------------------------------
  side_t discard_side_s0;

  if (LATENCY > 1) begin : g_side_head
    bmj_delay_ctl #(
        .WIDTH ($bits(side_t)),
        .STAGES(LATENCY - 1)
    ) u_side_delay_head (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_data (in_side),
        .out_data(discard_side_s0)
    );
  end else begin : g_side_wire
    assign discard_side_s0 = in_side;
  end

  bmj_delay_ctl #(
      .WIDTH ($bits(side_t)),
      .STAGES(1)
  ) u_side_delay_tail (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (discard_side_s0),
      .out_data(out_side)
  );

  // ----------------------------------------------------------------------------
  // Output phase
  // ----------------------------------------------------------------------------
  logic [PHASE_BITS-1:0] discard_phase_s0;

  if (CLOCKS > 1) begin : g_phase
    logic [PHASE_BITS-1:0] discard_phase_q;

    assign discard_phase_s0 = discard_side_s0.first ? '0 : discard_phase_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        discard_phase_q <= '0;
      end else begin
        discard_phase_q <= discard_phase_s0 + PHASE_BITS'(1);
      end
    end
  end else begin : g_no_phase
    assign discard_phase_s0 = '0;
  end

  // ----------------------------------------------------------------------------
  // Input history
  // ----------------------------------------------------------------------------
  quarter_t [AGE_MAX:0][IN_QUARTERS-1:0] hist_x_s0;
  quarter_t [AGE_MAX:0][IN_QUARTERS-1:0] hist_y_s0;

  if (AGE_MAX > 0) begin : g_history
    quarter_t [AGE_MAX:1][IN_QUARTERS-1:0] hist_x_q;
    quarter_t [AGE_MAX:1][IN_QUARTERS-1:0] hist_y_q;

    always_ff @(posedge clk) begin
      hist_x_q[1] <= in_x;
      hist_y_q[1] <= in_y;
      for (int age = 2; age <= AGE_MAX; age++) begin
        hist_x_q[age] <= hist_x_q[age-1];
        hist_y_q[age] <= hist_y_q[age-1];
      end
    end

    assign hist_x_s0 = {hist_x_q, in_x};
    assign hist_y_s0 = {hist_y_q, in_y};
  end else begin : g_no_history
    assign hist_x_s0 = in_x;
    assign hist_y_s0 = in_y;
  end

  // ----------------------------------------------------------------------------
  // Output pieces
  // ----------------------------------------------------------------------------
  quarter_t [OUT_QUARTERS-1:0] discard_out_x_s0;
  quarter_t [OUT_QUARTERS-1:0] discard_out_y_s0;

  always_comb begin
    int age;
    int source;
    age    = 0;
    source = 0;
    for (int quarter = 0; quarter < OUT_QUARTERS; quarter++) begin
      age                       = discard_age(POINTS, int'(discard_phase_s0), quarter);
      source                    = discard_source(POINTS, int'(discard_phase_s0), quarter);
      discard_out_x_s0[quarter] = hist_x_s0[age][source];
      discard_out_y_s0[quarter] = hist_y_s0[age][source];
    end
  end

  always_ff @(posedge clk) begin
    out_x <= discard_out_x_s0;
    out_y <= discard_out_y_s0;
  end

endmodule
