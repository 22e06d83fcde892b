// ============================================================================
// bmj_build_pkg.sv
// Channel latency of a build
// ============================================================================

package bmj_build_pkg;

  import bmj_pkg::*;
  import bmj_fft_pkg::*;

  // Port to port, ADC word in to soft symbols out
  function automatic int latency(int fft_points);
    return LAT_ADC_IF
         + framer_latency(fft_points)
         + fft_latency(fft_points, FFT_LANES, 1'b0)
         + LAT_CD_MULT
         + fft_latency(fft_points, FFT_LANES, 1'b1)
         + discard_latency(fft_points)
         + LAT_DBP
         + LAT_FARROW
         + LAT_MIMO
         + LAT_FOE
         + LAT_PILOT
         + LAT_BPS
         + LAT_FEC;
  endfunction

endpackage
