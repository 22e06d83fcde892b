// ============================================================================
// bmj_fft.sv
// Parallel pipelined radix-2^2 FFT
// ============================================================================

module bmj_fft
  import bmj_fft_pkg::*;
#(
    parameter int POINTS  = 1024,
    parameter int LANES   = 256,
    parameter bit INVERSE = 1'b0
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   in_valid,
    input  logic                                   in_first,
    input  logic          [bmj_pkg::LOG2N_MAX-1:0] in_shift,
    input  bmj_pkg::cpx_t [             LANES-1:0] in_data,
    output logic                                   out_valid,
    output logic                                   out_first,
    output logic                                   out_ovf,
    output bmj_pkg::cpx_t [             LANES-1:0] out_data
);

  localparam int LOG2N = log2_int(POINTS);
  localparam int CLOCKS = POINTS / LANES;
  localparam int COUNT_W = (CLOCKS > 1) ? log2_int(CLOCKS) : 1;
  localparam int NUM_OPS = LOG2N + LOG2N / 2 - 1;
  localparam int LATENCY = fft_latency(POINTS, LANES, INVERSE);

  localparam bit POINTS_OK = (LOG2N % 2 == 0) && (POINTS == (1 << LOG2N))
      && (LOG2N <= bmj_pkg::LOG2N_MAX);
  localparam bit LANES_OK = (LANES == (1 << log2_int(LANES))) && (LANES >= 4) && (LANES <= POINTS);

  if (!POINTS_OK || !LANES_OK) begin : g_bad_size
    $error("bmj_fft: POINTS must be a power of 4 up to 1024, LANES a power of 2 in 4..POINTS");
  end

  // ----------------------------------------------------------------------------
  // Block schedule
  // ----------------------------------------------------------------------------
  logic [bmj_pkg::LOG2N_MAX-1:0] in_shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_shift_q <= '0;
    end else if (in_first) begin
      in_shift_q <= in_shift;
    end
  end

  // The first stage scales by a copy without reset, so that no clear pin
  // heads its lanes. The copy loads what the schedule loads, so it differs
  // only after a first mark inside a reset, which starts no block.
  (* keep *) logic [bmj_pkg::LOG2N_MAX-1:0] in_shift_copy_q;

  always_ff @(posedge clk) begin
    in_shift_copy_q <= in_first ? in_shift : in_shift_q;
  end

  // ----------------------------------------------------------------------------
  // Stage chain
  // ----------------------------------------------------------------------------
  // Node k is the input of operation k. A twiddle multiply sits after every
  // odd butterfly stage but the last, in both directions.
  fft_tag_t                  node_tag   [NUM_OPS+1];
  fft_select_t               node_select[NUM_OPS+1];
  bmj_pkg::cpx_t [LANES-1:0] node_data  [NUM_OPS+1];

  assign node_tag[0].first    = in_first;
  assign node_tag[0].ovf      = 1'b0;
  assign node_tag[0].shift    = in_first ? in_shift : in_shift_q;
  assign node_select[0].first = in_first;
  assign node_select[0].shift = in_first ? in_shift : in_shift_copy_q;
  assign node_data[0]         = in_data;

  for (genvar stage = 0; stage < LOG2N; stage++) begin : g_stage
    localparam int OP = stage + stage / 2;

    if (stage_span(POINTS, stage, INVERSE) >= LANES) begin : g_commutator
      bmj_fft_commutator #(
          .POINTS (POINTS),
          .LANES  (LANES),
          .STAGE  (stage),
          .INVERSE(INVERSE)
      ) u_commutator (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_tag    (node_tag[OP]),
          .in_select (node_select[OP]),
          .in_data   (node_data[OP]),
          .out_tag   (node_tag[OP+1]),
          .out_select(node_select[OP+1]),
          .out_data  (node_data[OP+1])
      );
    end else begin : g_spatial
      bmj_fft_stage #(
          .POINTS (POINTS),
          .LANES  (LANES),
          .STAGE  (stage),
          .INVERSE(INVERSE)
      ) u_stage (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_tag    (node_tag[OP]),
          .in_select (node_select[OP]),
          .in_data   (node_data[OP]),
          .out_tag   (node_tag[OP+1]),
          .out_select(node_select[OP+1]),
          .out_data  (node_data[OP+1])
      );
    end

    if (stage_has_twiddle(POINTS, stage)) begin : g_twiddle
      bmj_fft_twiddle #(
          .POINTS (POINTS),
          .LANES  (LANES),
          .PAIR   (twiddle_pair(POINTS, stage, INVERSE)),
          .INVERSE(INVERSE)
      ) u_twiddle (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_tag    (node_tag[OP+1]),
          .in_select (node_select[OP+1]),
          .in_data   (node_data[OP+1]),
          .out_tag   (node_tag[OP+2]),
          .out_select(node_select[OP+2]),
          .out_data  (node_data[OP+2])
      );
    end
  end

  assign out_data = node_data[NUM_OPS];

  // ----------------------------------------------------------------------------
  // Valid and first marks
  // ----------------------------------------------------------------------------
  bmj_delay_ctl #(
      .WIDTH (2),
      .STAGES(LATENCY)
  ) u_mark_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({in_valid, in_first}),
      .out_data({out_valid, out_first})
  );

  // ----------------------------------------------------------------------------
  // Block saturation flag
  // ----------------------------------------------------------------------------
  logic               ovf_first_s0;
  logic               ovf_word_s0;
  logic               ovf_active_q;
  logic [COUNT_W-1:0] ovf_count_q;
  logic               ovf_sticky_q;
  logic               ovf_in_block_s0;
  logic [COUNT_W-1:0] ovf_count_s0;
  logic               ovf_last_s0;
  logic               ovf_sticky_s0;

  assign ovf_first_s0    = node_tag[NUM_OPS].first;
  assign ovf_word_s0     = node_tag[NUM_OPS].ovf;
  assign ovf_in_block_s0 = ovf_first_s0 | ovf_active_q;
  assign ovf_count_s0    = ovf_first_s0 ? '0 : ovf_count_q + COUNT_W'(1);
  assign ovf_last_s0     = ovf_in_block_s0 && (32'(ovf_count_s0) == CLOCKS - 1);
  assign ovf_sticky_s0   = ovf_word_s0 | (ovf_sticky_q & ~ovf_first_s0);
  assign out_ovf         = ovf_last_s0 & ovf_sticky_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_active_q <= 1'b0;
      ovf_count_q  <= '0;
      ovf_sticky_q <= 1'b0;
    end else begin
      ovf_active_q <= ovf_in_block_s0 & ~ovf_last_s0;
      ovf_count_q  <= ovf_count_s0;
      ovf_sticky_q <= ovf_sticky_s0;
    end
  end

endmodule
