// ============================================================================
// bmj_channel_chk.sv
// Bound assertions for one channel's datapath marks
// ============================================================================

module bmj_channel_chk
  import bmj_pkg::*;
#(
    parameter int FFT_POINTS = 1024
) (
    input logic                  clk,
    input logic                  rst_n,
    input side_t                 pin_adcif_side,
    input side_t                 fft_mult_side_s0,
    input logic                  fft_mult_valid_x,
    input logic                  fft_mult_first_x,
    input logic                  fft_mult_valid_y,
    input logic                  fft_mult_first_y,
    input side_t                 mult_side_s0,
    input logic                  mult_ifft_valid,
    input logic                  mult_ifft_first,
    input side_t                 ifft_discard_side_s0,
    input logic                  ifft_discard_valid_x,
    input logic                  ifft_discard_first_x,
    input logic                  ifft_discard_valid_y,
    input logic                  ifft_discard_first_y,
    input side_t                 farrow_mimo_side_s0,
    input logic                  out_frame_valid,
    input ch_cfg_t               cfg,
    input side_t                 foe_pilot_side_s0,
    input pilot_cfg_t            foe_pilot_cfg_s0,
    input side_t                 pilot_bps_side_s0,
    input logic       [SYMS-1:0] out_pilot_x,
    input logic       [SYMS-1:0] out_pilot_y,
    input logic       [SYMS-1:0] out_pilot_start_x,
    input logic       [SYMS-1:0] out_pilot_start_y,
    input ch_stat_t              out_stat
);

  localparam int LATENCY        = bmj_build_pkg::latency(FFT_POINTS);
  localparam int BLOCK_CLOCKS   = block_clocks(FFT_POINTS);
  localparam int LAT_TO_PILOT   = LATENCY - LAT_PILOT - LAT_BPS - LAT_FEC;
  localparam int PILOT_STATUS_W = $bits(out_stat.pilot) / 2;
  localparam int PILOT_STATE_W  = $bits(pilot_state_e);

  // ----------------------------------------------------------------------------
  // Input marks delayed by the channel latency
  // ----------------------------------------------------------------------------
  logic [LATENCY-1:0] chk_valid_line_q;
  int unsigned        chk_filled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_valid_line_q <= '0;
      chk_filled_q     <= 0;
    end else begin
      chk_valid_line_q <= {chk_valid_line_q[LATENCY-2:0], pin_adcif_side.valid};
      if (chk_filled_q < LATENCY) chk_filled_q <= chk_filled_q + 1;
    end
  end

  // ----------------------------------------------------------------------------
  // Pilot settings and sideband delayed to the pilot unit and through it
  // ----------------------------------------------------------------------------
  pilot_cfg_t [LAT_TO_PILOT-1:0] chk_pilot_cfg_line_q;
  side_t      [   LAT_PILOT-1:0] chk_pilot_side_line_q;

  always_ff @(posedge clk) begin
    chk_pilot_cfg_line_q  <= {chk_pilot_cfg_line_q[LAT_TO_PILOT-2:0], cfg.pilot};
    chk_pilot_side_line_q <= {chk_pilot_side_line_q[LAT_PILOT-2:0], foe_pilot_side_s0};
  end

  // ----------------------------------------------------------------------------
  // Properties
  // ----------------------------------------------------------------------------
  // Every accepted word leaves exactly LATENCY clocks later, and no other
  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_frame_valid == chk_valid_line_q[LATENCY-1])
  else $error("frame-valid differs from the input valid mark %0d clocks earlier", LATENCY);

  // Transform marks agree with the sideband carried around them
  a_fft_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
    fft_mult_valid_x == fft_mult_side_s0.valid && fft_mult_first_x == fft_mult_side_s0.first &&
    fft_mult_valid_y == fft_mult_side_s0.valid && fft_mult_first_y == fft_mult_side_s0.first)
  else $error("forward FFT marks differ from the sideband");

  a_mult_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
    mult_ifft_valid == mult_side_s0.valid && mult_ifft_first == mult_side_s0.first)
  else $error("multiplier marks differ from the sideband");

  a_ifft_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
    ifft_discard_valid_x == ifft_discard_side_s0.valid &&
    ifft_discard_first_x == ifft_discard_side_s0.first &&
    ifft_discard_valid_y == ifft_discard_side_s0.valid &&
    ifft_discard_first_y == ifft_discard_side_s0.first)
  else $error("inverse FFT marks differ from the sideband");

  // One Farrow delay per block
  a_mu_per_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    (chk_filled_q >= LATENCY && !farrow_mimo_side_s0.first && BLOCK_CLOCKS > 1)
    |-> farrow_mimo_side_s0.mu == $past(farrow_mimo_side_s0.mu))
  else $error("Farrow delay changed inside a block");

  // Every word reaches the pilot unit with the settings of its block, and the
  // words in flight at a reset with pilot mode off
  a_pilot_cfg :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_filled_q >= LAT_TO_PILOT |->
      foe_pilot_cfg_s0 == (chk_pilot_cfg_line_q[LAT_TO_PILOT-1].en ?
                           chk_pilot_cfg_line_q[LAT_TO_PILOT-1] : '0))
  else $error("pilot settings differ from the settings %0d clocks earlier", LAT_TO_PILOT);

  a_pilot_cfg_off_zero :
  assert property (@(posedge clk) !foe_pilot_cfg_s0.en |-> foe_pilot_cfg_s0 == '0)
  else $error("pilot settings not zero with pilot mode off");

  a_pilot_off_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_filled_q < LAT_TO_PILOT |-> !foe_pilot_cfg_s0.en)
  else $error("pilot mode on for a word in flight at the reset");

  // The pilot unit passes the sideband unchanged
  a_pilot_side :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_filled_q >= LAT_PILOT |-> pilot_bps_side_s0 == chk_pilot_side_line_q[LAT_PILOT-1])
  else $error("pilot unit sideband differs from its input %0d clocks earlier", LAT_PILOT);

  // Pilot marks only on valid words, and sequence starts only on pilots
  a_pilot_masks :
  assert property (@(posedge clk) disable iff (!rst_n)
    !out_frame_valid |-> (out_pilot_x | out_pilot_y | out_pilot_start_x | out_pilot_start_y) == '0)
  else $error("pilot marks on a word with frame valid low");

  a_pilot_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
    (out_pilot_start_x & ~out_pilot_x) == '0 && (out_pilot_start_y & ~out_pilot_y) == '0)
  else $error("sequence start mark outside the pilot mask");

  // Candidate fields read zero in OFF and SEARCH
  for (genvar p = 0; p < 2; p++) begin : g_pilot_status
    logic [PILOT_STATUS_W-1:0] chk_status;

    assign chk_status = out_stat.pilot[PILOT_STATUS_W*p+:PILOT_STATUS_W];

    a_pilot_status_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      chk_status[PILOT_STATE_W-1:0] inside {PILOT_OFF, PILOT_SEARCH}
      |-> chk_status[PILOT_STATUS_W-1:PILOT_STATE_W] == '0)
    else $error("pilot status of polarization %0d shows a candidate while idle", p);
  end

  // Blocks start every BLOCK_CLOCKS words at the input. The sampled reset is
  // in the antecedent because the counter holds its first word while in reset,
  // and at the release edge disable iff already sees the reset high.
  a_input_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && pin_adcif_side.first |-> ##BLOCK_CLOCKS pin_adcif_side.first)
  else $error("input block spacing broken");

endmodule

bind bmj_channel bmj_channel_chk #(
    .FFT_POINTS(FFT_POINTS)
) u_channel_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pin_adcif_side      (pin_adcif_side),
    .fft_mult_side_s0    (fft_mult_side_s0),
    .fft_mult_valid_x    (fft_mult_valid_x),
    .fft_mult_first_x    (fft_mult_first_x),
    .fft_mult_valid_y    (fft_mult_valid_y),
    .fft_mult_first_y    (fft_mult_first_y),
    .mult_side_s0        (mult_side_s0),
    .mult_ifft_valid     (mult_ifft_valid),
    .mult_ifft_first     (mult_ifft_first),
    .ifft_discard_side_s0(ifft_discard_side_s0),
    .ifft_discard_valid_x(ifft_discard_valid_x),
    .ifft_discard_first_x(ifft_discard_first_x),
    .ifft_discard_valid_y(ifft_discard_valid_y),
    .ifft_discard_first_y(ifft_discard_first_y),
    .farrow_mimo_side_s0 (farrow_mimo_side_s0),
    .out_frame_valid     (out_frame_valid),
    .cfg                 (cfg),
    .foe_pilot_side_s0   (foe_pilot_side_s0),
    .foe_pilot_cfg_s0    (foe_pilot_cfg_s0),
    .pilot_bps_side_s0   (pilot_bps_side_s0),
    .out_pilot_x         (out_pilot_x),
    .out_pilot_y         (out_pilot_y),
    .out_pilot_start_x   (out_pilot_start_x),
    .out_pilot_start_y   (out_pilot_start_y),
    .out_stat            (out_stat)
);
