// ============================================================================
// bmj_tb_pkg.sv
// Testbench classes of the top level
// ============================================================================

package bmj_tb_pkg;
  timeunit 1ps; timeprecision 1ps;
  import bmj_pkg::*;

  // SQNR limits of the datapath specification, FFT section, quantization
  // limits: each transform, and framer to discard at unit gain. Both hold
  // for a Gaussian input at the ADC interface's output level.
  localparam real FFT_MIN_SQNR_DB = 50.0;
  localparam real ROUNDTRIP_MIN_SQNR_DB = 47.0;

  `include "bmj_tb_log.svh"
  `include "bmj_tb_regmap.svh"
  `include "bmj_tb_cfg.svh"
  `include "bmj_tb_dbp_check.svh"
  `include "bmj_tb_probe_hub.svh"
  `include "bmj_tb_reset_model.svh"
  `include "bmj_tb_reg_model.svh"
  `include "bmj_tb_apb_agent.svh"
  `include "bmj_tb_scenario.svh"
  `include "bmj_tb_adc_model.svh"
  `include "bmj_tb_scoreboard.svh"
  `include "bmj_tb_coverage.svh"
  `include "bmj_tb_env.svh"
  `include "bmj_tb_tests.svh"
  `include "bmj_tb_tests_cover.svh"
  `include "bmj_tb_tests_stats.svh"
  `include "bmj_tb_tests_est.svh"
  `include "bmj_tb_tests_review.svh"
  `include "bmj_tb_tests_gaps.svh"
  `include "bmj_tb_tests_dbp.svh"
  `include "bmj_tb_tests_pilot.svh"
endpackage
