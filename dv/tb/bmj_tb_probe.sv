// ============================================================================
// bmj_tb_probe.sv
// Probe of the channel's named datapath points
// ============================================================================

module bmj_tb_probe
  import bmj_pkg::*;
  import bmj_tb_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input cpx_t     [    LANES-1:0] adcif_x,
    input cpx_t     [    LANES-1:0] adcif_y,
    input side_t                    adcif_side,
    input cpx_t     [FFT_LANES-1:0] fft_in_x,
    input cpx_t     [FFT_LANES-1:0] fft_in_y,
    input side_t                    fft_in_side,
    input cpx_t     [FFT_LANES-1:0] fft_out_x,
    input cpx_t     [FFT_LANES-1:0] fft_out_y,
    input side_t                    fft_out_side,
    input cpx_t     [FFT_LANES-1:0] ifft_in_x,
    input cpx_t     [FFT_LANES-1:0] ifft_in_y,
    input side_t                    ifft_in_side,
    input cpx_t     [FFT_LANES-1:0] ifft_out_x,
    input cpx_t     [FFT_LANES-1:0] ifft_out_y,
    input side_t                    ifft_out_side,
    input cpx_t     [    LANES-1:0] dbp_in_x,
    input cpx_t     [    LANES-1:0] dbp_in_y,
    input side_t                    dbp_in_side,
    input dbp_cfg_t                 dbp_in_cfg,
    input cpx_t     [    LANES-1:0] dbp_out_x,
    input cpx_t     [    LANES-1:0] dbp_out_y,
    input side_t                    dbp_out_side,
    input cpx_t     [    LANES-1:0] farrow_x,
    input cpx_t     [    LANES-1:0] farrow_y,
    input side_t                    farrow_side
);
  timeunit 1ps; timeprecision 1ps;

  int channel;

  initial channel = bmj_tb_probe_hub::register_path($sformatf("%m"));

  function automatic void pass(probe_point_e point, longint sample, cpx_t [FFT_LANES-1:0] x,
                               cpx_t [FFT_LANES-1:0] y, int lanes, side_t side);
    cpx_t x_array[];
    cpx_t y_array[];
    x_array = new[lanes];
    y_array = new[lanes];
    for (int l = 0; l < lanes; l++) begin
      x_array[l] = x[l];
      y_array[l] = y[l];
    end
    bmj_tb_probe_hub::sample (channel, point, sample, x_array, y_array, side);
  endfunction

  // Values just before the edge, as the next stage captures them
  always @(posedge clk) begin
    if (bmj_tb_probe_hub::enabled) begin
      longint sample;
      sample = edge_now();
      bmj_tb_probe_hub::record_side(channel, sample, adcif_side, farrow_side);
      bmj_tb_probe_hub::record_dbp(channel, sample, rst_n, dbp_in_x, dbp_in_y, dbp_in_side,
                                   dbp_in_cfg, dbp_out_x, dbp_out_y, dbp_out_side);
      if (bmj_tb_probe_hub::tap_on[channel])
        bmj_tb_probe_hub::record_tap(channel, sample, adcif_x, adcif_y, adcif_side.valid);
      if (bmj_tb_probe_hub::wants_data()) begin
        pass(PROBE_ADCIF, sample, {adcif_x, adcif_x}, {adcif_y, adcif_y}, LANES, adcif_side);
        pass(PROBE_FFT_IN, sample, fft_in_x, fft_in_y, FFT_LANES, fft_in_side);
        pass(PROBE_FFT_OUT, sample, fft_out_x, fft_out_y, FFT_LANES, fft_out_side);
        pass(PROBE_IFFT_IN, sample, ifft_in_x, ifft_in_y, FFT_LANES, ifft_in_side);
        pass(PROBE_IFFT_OUT, sample, ifft_out_x, ifft_out_y, FFT_LANES, ifft_out_side);
      end
    end
  end

endmodule

bind bmj_channel bmj_tb_probe u_tb_probe (
    .clk          (clk),
    .rst_n        (rst_n),
    .adcif_x      (adcif_framer_x_s0),
    .adcif_y      (adcif_framer_y_s0),
    .adcif_side   (adcif_framer_side_s0),
    .fft_in_x     (framer_fft_x_s0),
    .fft_in_y     (framer_fft_y_s0),
    .fft_in_side  (framer_fft_side_s0),
    .fft_out_x    (fft_mult_x_s0),
    .fft_out_y    (fft_mult_y_s0),
    .fft_out_side (fft_mult_side_s0),
    .ifft_in_x    (mult_ifft_x_s0),
    .ifft_in_y    (mult_ifft_y_s0),
    .ifft_in_side (mult_ifft_side_s0),
    .ifft_out_x   (ifft_discard_x_s0),
    .ifft_out_y   (ifft_discard_y_s0),
    .ifft_out_side(ifft_discard_side_s0),
    .dbp_in_x     (discard_dbp_x_s0),
    .dbp_in_y     (discard_dbp_y_s0),
    .dbp_in_side  (discard_dbp_side_s0),
    .dbp_in_cfg   (discard_dbp_cfg_s0),
    .dbp_out_x    (dbp_farrow_x_s0),
    .dbp_out_y    (dbp_farrow_y_s0),
    .dbp_out_side (dbp_farrow_side_s0),
    .farrow_x     (farrow_mimo_x_s0),
    .farrow_y     (farrow_mimo_y_s0),
    .farrow_side  (farrow_mimo_side_s0)
);
