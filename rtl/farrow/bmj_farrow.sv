// ============================================================================
// bmj_farrow.sv
// Cubic Farrow interpolator for the residual timing phase
// ============================================================================

module bmj_farrow
  import bmj_pkg::*;
#(
    parameter int SAMPLES = LANES
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // Only the Farrow fields of the configuration are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  ch_cfg_t               cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cpx_t    [SAMPLES-1:0] in_x,
    input  cpx_t    [SAMPLES-1:0] in_y,
    input  side_t                 in_side,
    output cpx_t    [SAMPLES-1:0] out_x,
    output cpx_t    [SAMPLES-1:0] out_y,
    output side_t                 out_side,
    output logic                  out_clamp
);

  localparam int POW_W = 17;
  localparam int STREAMS = 4;
  localparam int SIDE_W = $bits(side_t);

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------
  cpx_t [SAMPLES-1:0] word_x_s0;
  cpx_t [SAMPLES-1:0] word_y_s0;

  always_ff @(posedge clk) begin
    word_x_s0 <= in_x;
    word_y_s0 <= in_y;
  end

  // --------------------------------------------------------------------------
  // Delay and its powers
  // --------------------------------------------------------------------------
  logic                    clamp_s0;
  logic signed [POW_W-1:0] mu1_s3;
  logic signed [POW_W-1:0] mu2_s3;
  logic signed [POW_W-1:0] mu3_s3;

  bmj_farrow_coef #(
      .POW_W(POW_W)
  ) u_coef (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_force_en(cfg.farrow_force_en),
      .cfg_force_mu(cfg.farrow_force_mu),
      .in_mu       (in_side.mu),
      .out_clamp_s0(clamp_s0),
      .out_mu1_s3  (mu1_s3),
      .out_mu2_s3  (mu2_s3),
      .out_mu3_s3  (mu3_s3)
  );

  // --------------------------------------------------------------------------
  // Four real streams, the next word's head comes from the input port
  // --------------------------------------------------------------------------
  logic signed [STREAMS-1:0][SAMPLES-1:0][SAMPLE_W-1:0] stream_word_s0;
  logic signed [STREAMS-1:0][        1:0][SAMPLE_W-1:0] stream_next_head;
  logic signed [STREAMS-1:0][SAMPLES-1:0][SAMPLE_W-1:0] stream_out;

  always_comb begin
    for (int n = 0; n < SAMPLES; n++) begin
      stream_word_s0[0][n] = word_x_s0[n].re;
      stream_word_s0[1][n] = word_x_s0[n].im;
      stream_word_s0[2][n] = word_y_s0[n].re;
      stream_word_s0[3][n] = word_y_s0[n].im;
    end
    for (int n = 0; n < 2; n++) begin
      stream_next_head[0][n] = in_x[n].re;
      stream_next_head[1][n] = in_x[n].im;
      stream_next_head[2][n] = in_y[n].re;
      stream_next_head[3][n] = in_y[n].im;
    end
  end

  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    bmj_farrow_path #(
        .SAMPLES(SAMPLES),
        .POW_W  (POW_W)
    ) u_path (
        .clk         (clk),
        .in_word_s0  (stream_word_s0[stream]),
        .in_next_head(stream_next_head[stream]),
        .in_mu1_s3   (mu1_s3),
        .in_mu2_s3   (mu2_s3),
        .in_mu3_s3   (mu3_s3),
        .out_word    (stream_out[stream])
    );
  end

  always_comb begin
    for (int n = 0; n < SAMPLES; n++) begin
      out_x[n].re = stream_out[0][n];
      out_x[n].im = stream_out[1][n];
      out_y[n].re = stream_out[2][n];
      out_y[n].im = stream_out[3][n];
    end
  end

  // --------------------------------------------------------------------------
  // Sideband and clamp event
  // --------------------------------------------------------------------------
  side_t side_s0;
  logic  clamp_event_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_s0 <= SIDE_IDLE;
    end else begin
      side_s0 <= in_side;
    end
  end

  assign clamp_event_s0 = clamp_s0 && side_s0.first && side_s0.valid;

  bmj_delay_ctl #(
      .WIDTH (SIDE_W + 1),
      .STAGES(LAT_FARROW - 1)
  ) u_side_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({side_s0, clamp_event_s0}),
      .out_data({out_side, out_clamp})
  );

endmodule
