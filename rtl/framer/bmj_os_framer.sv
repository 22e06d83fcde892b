// ============================================================================
// bmj_os_framer.sv
// Overlap-save framer, 128 samples in, 256 out
// ============================================================================

// Block b holds samples (N/2)b - N/4 to (N/2)b + 3N/4 - 1. Each output piece
// of 64 samples is picked from a short history of input words by the block
// phase, so the framer never stalls and holds no more than a block.
module bmj_os_framer
  import bmj_pkg::*;
  import bmj_fft_pkg::*;
#(
    parameter int POINTS = 1024
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  cpx_t  [    LANES-1:0] in_x,
    input  cpx_t  [    LANES-1:0] in_y,
    input  side_t                 in_side,
    output cpx_t  [FFT_LANES-1:0] out_x,
    output cpx_t  [FFT_LANES-1:0] out_y,
    output side_t                 out_side
);

  localparam int CLOCKS = POINTS / FFT_LANES;
  localparam int PHASE_BITS = (CLOCKS > 1) ? log2_int(CLOCKS) : 1;
  localparam int LATENCY = framer_latency(POINTS);
  localparam int AGE_MAX = framer_age_max(POINTS);
  localparam int IN_QUARTERS = LANES / QUARTER;
  localparam int OUT_QUARTERS = FFT_LANES / QUARTER;

  typedef cpx_t [QUARTER-1:0] quarter_t;

  // ----------------------------------------------------------------------------
  // Sideband
  // ----------------------------------------------------------------------------
  side_t framer_side_s0;

  if (LATENCY > 1) begin : g_side_head
    bmj_delay_ctl #(
        .WIDTH ($bits(side_t)),
        .STAGES(LATENCY - 1)
    ) u_side_delay_head (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_data (in_side),
        .out_data(framer_side_s0)
    );
  end else begin : g_side_wire
    assign framer_side_s0 = in_side;
  end

  bmj_delay_ctl #(
      .WIDTH ($bits(side_t)),
      .STAGES(1)
  ) u_side_delay_tail (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (framer_side_s0),
      .out_data(out_side)
  );

  // ----------------------------------------------------------------------------
  // Output phase
  // ----------------------------------------------------------------------------
  logic [PHASE_BITS-1:0] framer_phase_s0;

  if (CLOCKS > 1) begin : g_phase
    logic [PHASE_BITS-1:0] framer_phase_q;

    assign framer_phase_s0 = framer_side_s0.first ? '0 : framer_phase_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        framer_phase_q <= '0;
      end else begin
        framer_phase_q <= framer_phase_s0 + PHASE_BITS'(1);
      end
    end
  end else begin : g_no_phase
    assign framer_phase_s0 = '0;
  end

  // ----------------------------------------------------------------------------
  // Input history
  // ----------------------------------------------------------------------------
  // Age 0 is the word on the input
  quarter_t [AGE_MAX:0][IN_QUARTERS-1:0] hist_x_s0;
  quarter_t [AGE_MAX:0][IN_QUARTERS-1:0] hist_y_s0;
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

  // Words from before the reset ended read as zeros, so the first block after
  // a reset never carries stale samples into its edges.
  logic [AGE_MAX:0] hist_live_s0;
  logic [AGE_MAX:1] hist_live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_live_q <= '0;
    end else begin
      hist_live_q <= {hist_live_q[AGE_MAX-1:1], 1'b1};
    end
  end

  assign hist_live_s0 = {hist_live_q, 1'b1};

  // ----------------------------------------------------------------------------
  // Output pieces
  // ----------------------------------------------------------------------------
  quarter_t [OUT_QUARTERS-1:0] framer_out_x_s0;
  quarter_t [OUT_QUARTERS-1:0] framer_out_y_s0;

  always_comb begin
    int age;
    int source;
    age    = 0;
    source = 0;
    for (int quarter = 0; quarter < OUT_QUARTERS; quarter++) begin
      age                      = framer_age(POINTS, int'(framer_phase_s0), quarter);
      source                   = framer_source(POINTS, int'(framer_phase_s0), quarter);
      framer_out_x_s0[quarter] = hist_live_s0[age] ? hist_x_s0[age][source] : '0;
      framer_out_y_s0[quarter] = hist_live_s0[age] ? hist_y_s0[age][source] : '0;
    end
  end

  always_ff @(posedge clk) begin
    out_x <= framer_out_x_s0;
    out_y <= framer_out_y_s0;
  end

endmodule
