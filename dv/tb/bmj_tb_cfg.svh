// ============================================================================
// bmj_tb_cfg.svh
// Build constants and run options of one test
// ============================================================================

class bmj_tb_cfg;
  int          fft_points;
  int          num_channels;
  int          disp_max;
  int          block_clocks;
  int          log2_points;
  int          latency;  // bmj_build_pkg::latency(FFT_POINTS)
  int          latency_target;  // the specification's target
  int          latency_stated;  // the interface specification's L
  string       test_name;
  string       scenario;
  string       root;
  string       out_dir;
  int unsigned seed;
  int          clocks;  // traffic length of random tests
  real         min_sqnr_db;  // FFT and IFFT probe bound
  real         min_roundtrip_db;  // unity-filter bound
  int          slip_trace;  // words between trace snapshots of the slip counters, 0 off

  function new(int fft_points, int latency);
    this.fft_points = fft_points;
    this.latency = latency;
    this.num_channels = (fft_points == LARGE_FFT_POINTS) ? LARGE_NUM_CHANNELS : SMALL_NUM_CHANNELS;
    this.disp_max = (fft_points == LARGE_FFT_POINTS) ? LARGE_DISP_MAX : SMALL_DISP_MAX;
    this.block_clocks = bmj_pkg::block_clocks(fft_points);
    this.log2_points = log2_int(fft_points);
    this.latency_target = (fft_points == LARGE_FFT_POINTS) ? 200 : 150;
    this.latency_stated = (fft_points == LARGE_FFT_POINTS) ? 161 : 145;
    test_name = "latency";
    scenario = "";
    root = ".";
    out_dir = ".";
    seed = 1;
    clocks = 0;
    min_sqnr_db = FFT_MIN_SQNR_DB;
    min_roundtrip_db = ROUNDTRIP_MIN_SQNR_DB;
    slip_trace = 0;
  endfunction

  function void read_plusargs();
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("SCENARIO=%s", scenario));
    void'($value$plusargs("ROOT=%s", root));
    void'($value$plusargs("OUT=%s", out_dir));
    void'($value$plusargs("CLOCKS=%d", clocks));
    void'($value$plusargs("MIN_SQNR_DB=%f", min_sqnr_db));
    void'($value$plusargs("MIN_ROUNDTRIP_DB=%f", min_roundtrip_db));
    void'($value$plusargs("SLIP_TRACE=%d", slip_trace));
  endfunction
endclass
