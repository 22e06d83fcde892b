// ============================================================================
// bmj_tb_coverage.svh
// Cover points of the test plan
// ============================================================================

typedef enum int {
  REGION_GLOBAL,
  REGION_CONFIG,
  REGION_COMMAND,
  REGION_STATUS,
  REGION_UNMAPPED,
  REGION_ABSENT
} region_e;

typedef enum int {
  SWEEP_START_REFUSED,
  SWEEP_RESULT_CHECKED,
  SWEEP_RESULT_AFTER_WAIT,
  SWEEP_REQUEST_DROPPED,
  SWEEP_RESULT_APPLIED
} sweep_point_e;

typedef enum int {
  RESET_PIN,
  RESET_SOFT,
  RESET_BOTH,
  RESET_GLOBAL
} reset_kind_e;

typedef enum int {
  PILOT_POINT_STATE,
  PILOT_POINT_EXCHANGED,
  PILOT_POINT_EVENT,
  PILOT_POINT_COUNTER,
  PILOT_POINT_COMMIT,
  PILOT_POINT_RESET,
  PILOT_POINT_LOCK
} pilot_point_e;

// Every point is an explicit bin. Enum coverpoints without bins get the
// simulator's automatic bins over the whole int range, and crosses take no
// binsof, so combinations that cannot occur are left out of a coverpoint on
// the concatenated fields instead.
class bmj_tb_coverage;
  // Formatting is off so that every bin keeps a line of its own
  // verilog_format: off

  // --------------------------------------------------------------------------
  // Register transfers
  // --------------------------------------------------------------------------
  covergroup apb_cg with function sample (
      region_e region, bit write, bit error, int waits, bit in_reset
  );
    option.per_instance = 1;

    access_cp: coverpoint {3'(region), write, error} {
      bins global_read          = {{3'(REGION_GLOBAL), 1'b0, 1'b0}};
      bins global_write         = {{3'(REGION_GLOBAL), 1'b1, 1'b0}};
      bins global_write_error   = {{3'(REGION_GLOBAL), 1'b1, 1'b1}};
      bins config_read          = {{3'(REGION_CONFIG), 1'b0, 1'b0}};
      bins config_write         = {{3'(REGION_CONFIG), 1'b1, 1'b0}};
      bins command_read         = {{3'(REGION_COMMAND), 1'b0, 1'b0}};
      bins command_write        = {{3'(REGION_COMMAND), 1'b1, 1'b0}};
      bins command_write_error  = {{3'(REGION_COMMAND), 1'b1, 1'b1}};
      bins status_read          = {{3'(REGION_STATUS), 1'b0, 1'b0}};
      bins status_read_error    = {{3'(REGION_STATUS), 1'b0, 1'b1}};
      bins status_write         = {{3'(REGION_STATUS), 1'b1, 1'b0}};
      bins status_write_error   = {{3'(REGION_STATUS), 1'b1, 1'b1}};
      bins unmapped_read_error  = {{3'(REGION_UNMAPPED), 1'b0, 1'b1}};
      bins unmapped_write_error = {{3'(REGION_UNMAPPED), 1'b1, 1'b1}};
      bins absent_read_error    = {{3'(REGION_ABSENT), 1'b0, 1'b1}};
      bins absent_write_error   = {{3'(REGION_ABSENT), 1'b1, 1'b1}};
    }

    region_reset_cp: coverpoint {3'(region), in_reset} {
      bins global_running   = {{3'(REGION_GLOBAL), 1'b0}};
      bins config_running   = {{3'(REGION_CONFIG), 1'b0}};
      bins config_reset     = {{3'(REGION_CONFIG), 1'b1}};
      bins command_running  = {{3'(REGION_COMMAND), 1'b0}};
      bins command_reset    = {{3'(REGION_COMMAND), 1'b1}};
      bins status_running   = {{3'(REGION_STATUS), 1'b0}};
      bins status_reset     = {{3'(REGION_STATUS), 1'b1}};
      bins unmapped_running = {{3'(REGION_UNMAPPED), 1'b0}};
      bins unmapped_reset   = {{3'(REGION_UNMAPPED), 1'b1}};
      bins absent_running   = {{3'(REGION_ABSENT), 1'b0}};
    }

    waits_cp: coverpoint waits {
      bins none   = {0};
      bins waited = {[1 : 2]};
    }
  endgroup

  // --------------------------------------------------------------------------
  // Commands, counted only where they are issued
  // --------------------------------------------------------------------------
  covergroup command_cg with function sample (
      bit [5:0] bits, int phase, bit in_reset, bit first_after
  );
    option.per_instance = 1;

    apply_cp: coverpoint bits[0] iff (!in_reset) {bins issued = {1'b1};}
    commit_cp: coverpoint bits[1] iff (!in_reset) {bins issued = {1'b1};}
    snapshot_cp: coverpoint bits[2] iff (!in_reset) {bins issued = {1'b1};}
    clear_cp: coverpoint bits[3] iff (!in_reset) {bins issued = {1'b1};}
    mimo_reinit_cp: coverpoint bits[4] iff (!in_reset) {bins issued = {1'b1};}
    sweep_start_cp: coverpoint bits[5] iff (!in_reset) {bins issued = {1'b1};}
    phase_cp: coverpoint phase iff (!in_reset) {bins phase[] = {[0 : 3]};}
    in_reset_cp: coverpoint in_reset {bins refused = {1'b1};}
    first_after_cp: coverpoint first_after {bins accepted = {1'b1};}

    apply_phase: cross apply_cp, phase_cp;
    commit_phase: cross commit_cp, phase_cp;
  endgroup

  // --------------------------------------------------------------------------
  // Resets
  // --------------------------------------------------------------------------
  covergroup reset_cg with function sample (reset_kind_e kind, bit traffic);
    option.per_instance = 1;

    kind_cp: coverpoint kind {
      bins pin          = {RESET_PIN};
      bins soft_bit     = {RESET_SOFT};
      bins both         = {RESET_BOTH};
      bins global_reset = {RESET_GLOBAL};
    }

    traffic_cp: coverpoint traffic {
      bins idle = {1'b0};
      bins busy = {1'b1};
    }

    kind_traffic: cross kind_cp, traffic_cp;
  endgroup

  // --------------------------------------------------------------------------
  // ADC words
  // --------------------------------------------------------------------------
  covergroup word_cg with function sample (bit [3:0] valid, bit in_reset);
    option.per_instance = 1;

    valid_cp: coverpoint valid {
      bins all_valid = {4'hF};
      bins none      = {4'h0};
      bins partial   = {[4'h1 : 4'hE]};
    }

    in_reset_cp: coverpoint in_reset {
      bins running = {1'b0};
      bins reset   = {1'b1};
    }

    valid_reset: cross valid_cp, in_reset_cp;
  endgroup

  // --------------------------------------------------------------------------
  // Counter snapshots, read out of reset
  // --------------------------------------------------------------------------
  covergroup counter_cg with function sample (bit [7:0] offset, bit nonzero);
    option.per_instance = 1;

    counter_cp: coverpoint {offset, nonzero} {
      bins bank_swaps_zero        = {{CH_BANK_SWAPS, 1'b0}};
      bins bank_swaps_counted     = {{CH_BANK_SWAPS, 1'b1}};
      bins fft_ovf_zero           = {{CH_FFT_OVF, 1'b0}};
      bins fft_ovf_counted        = {{CH_FFT_OVF, 1'b1}};
      bins ifft_ovf_zero          = {{CH_IFFT_OVF, 1'b0}};
      bins ifft_ovf_counted       = {{CH_IFFT_OVF, 1'b1}};
      bins farrow_clamps_zero     = {{CH_FARROW_CLAMPS, 1'b0}};
      bins farrow_clamps_counted  = {{CH_FARROW_CLAMPS, 1'b1}};
      bins words_invalid_zero     = {{CH_WORDS_INVALID, 1'b0}};
      bins words_invalid_counted  = {{CH_WORDS_INVALID, 1'b1}};
      bins cycle_slips_zero       = {{CH_CYCLE_SLIPS, 1'b0}};
      bins cycle_slips_counted    = {{CH_CYCLE_SLIPS, 1'b1}};
      bins fec_sats_zero          = {{CH_FEC_SATS, 1'b0}};
      bins fec_sats_counted       = {{CH_FEC_SATS, 1'b1}};
      bins dbp_sats_zero          = {{CH_DBP_SATS, 1'b0}};
      bins dbp_sats_counted       = {{CH_DBP_SATS, 1'b1}};
    }
  endgroup

  // Statistics commands as issued, SNAPSHOT and CLEAR alone and together
  covergroup stats_cg with function sample (bit snapshot, bit clear);
    option.per_instance = 1;

    statistics_cp: coverpoint {snapshot, clear} {
      bins snapshot_only  = {2'b10};
      bins clear_only     = {2'b01};
      bins snapshot_clear = {2'b11};
    }
  endgroup

  // --------------------------------------------------------------------------
  // Interrupt sources, as IRQ_STATUS shows them set
  // --------------------------------------------------------------------------
  covergroup irq_cg with function sample (int source);
    option.per_instance = 1;

    source_cp: coverpoint source {
      bins bank_swap        = {0};
      bins fft_saturated    = {1};
      bins ifft_saturated   = {2};
      bins farrow_clamped   = {3};
      bins cycle_slip       = {4};
      bins soft_saturated   = {5};
      bins word_invalid     = {6};
      bins sweep_result     = {7};
      bins clear_meets_event = {8};
      bins dbp_saturated     = {9};
    }
  endgroup

  // --------------------------------------------------------------------------
  // Backpropagation, from the probe's check of the unit
  // --------------------------------------------------------------------------
  // Enable changes between consecutive valid words, on a first word of a block
  covergroup dbp_enable_cg with function sample (bit en, bit first);
    option.per_instance = 1;

    change_cp: coverpoint {en, first} {
      bins off_to_on_at_boundary = {2'b11};
      bins on_to_off_at_boundary = {2'b01};
    }
  endgroup

  // Checked words with the unit enabled
  covergroup dbp_word_cg with function sample (
      bit q_high, bit q_low, bit wrap_over, bit wrap_under
  );
    option.per_instance = 1;

    q_high_cp: coverpoint q_high {bins saturated = {1'b1};}
    q_low_cp: coverpoint q_low {bins saturated = {1'b1};}
    wrap_over_cp: coverpoint wrap_over {bins wrapped = {1'b1};}
    wrap_under_cp: coverpoint wrap_under {bins wrapped = {1'b1};}
  endgroup

  // Each tap (0 to 8) and XI (9) at its most positive and most negative
  covergroup dbp_limit_cg with function sample (int field, bit high);
    option.per_instance = 1;

    limit_cp: coverpoint {4'(field), high} {
      bins tap0_most  = {{4'd0, 1'b1}};
      bins tap0_least = {{4'd0, 1'b0}};
      bins tap1_most  = {{4'd1, 1'b1}};
      bins tap1_least = {{4'd1, 1'b0}};
      bins tap2_most  = {{4'd2, 1'b1}};
      bins tap2_least = {{4'd2, 1'b0}};
      bins tap3_most  = {{4'd3, 1'b1}};
      bins tap3_least = {{4'd3, 1'b0}};
      bins tap4_most  = {{4'd4, 1'b1}};
      bins tap4_least = {{4'd4, 1'b0}};
      bins tap5_most  = {{4'd5, 1'b1}};
      bins tap5_least = {{4'd5, 1'b0}};
      bins tap6_most  = {{4'd6, 1'b1}};
      bins tap6_least = {{4'd6, 1'b0}};
      bins tap7_most  = {{4'd7, 1'b1}};
      bins tap7_least = {{4'd7, 1'b0}};
      bins tap8_most  = {{4'd8, 1'b1}};
      bins tap8_least = {{4'd8, 1'b0}};
      bins xi_most    = {{4'd9, 1'b1}};
      bins xi_least   = {{4'd9, 1'b0}};
    }
  endgroup

  // --------------------------------------------------------------------------
  // Sweeps
  // --------------------------------------------------------------------------
  covergroup sweep_cg with function sample (sweep_point_e point);
    option.per_instance = 1;

    sweep_cp: coverpoint point {
      bins start_refused     = {SWEEP_START_REFUSED};
      bins result_checked    = {SWEEP_RESULT_CHECKED};
      bins result_after_wait = {SWEEP_RESULT_AFTER_WAIT};
      bins request_dropped   = {SWEEP_REQUEST_DROPPED};
      bins result_applied    = {SWEEP_RESULT_APPLIED};
    }
  endgroup

  // --------------------------------------------------------------------------
  // Pilot mode, as PILOT_STATUS, IRQ2_STATUS, the counters and the pilot
  // marks at the soft-symbol ports show it
  // --------------------------------------------------------------------------
  // field is the polarization (0 X, 1 Y) for a state or exchanged output,
  // the event number, or the counter (0 PILOT_ERRORS, 1 LOCK_LOSSES)
  covergroup pilot_cg with function sample (pilot_point_e point, int field, int value);
    option.per_instance = 1;

    state_cp: coverpoint {1'(field), 2'(value)} iff (point == PILOT_POINT_STATE) {
      bins x_off    = {{1'b0, 2'(PILOT_STATE_OFF)}};
      bins x_search = {{1'b0, 2'(PILOT_STATE_SEARCH)}};
      bins x_verify = {{1'b0, 2'(PILOT_STATE_VERIFY)}};
      bins x_locked = {{1'b0, 2'(PILOT_STATE_LOCKED)}};
      bins y_off    = {{1'b1, 2'(PILOT_STATE_OFF)}};
      bins y_search = {{1'b1, 2'(PILOT_STATE_SEARCH)}};
      bins y_verify = {{1'b1, 2'(PILOT_STATE_VERIFY)}};
      bins y_locked = {{1'b1, 2'(PILOT_STATE_LOCKED)}};
    }

    exchanged_cp: coverpoint field iff (point == PILOT_POINT_EXCHANGED) {
      bins x_exchanged = {0};
      bins y_exchanged = {1};
    }

    event_cp: coverpoint field iff (point == PILOT_POINT_EVENT) {
      bins lock = {PILOT_EVENT_LOCK};
      bins loss = {PILOT_EVENT_LOSS};
    }

    counter_cp: coverpoint {1'(field), value != 0} iff (point == PILOT_POINT_COUNTER) {
      bins errors_zero    = {2'b00};
      bins errors_counted = {2'b01};
      bins losses_zero    = {2'b10};
      bins losses_counted = {2'b11};
    }

    commit_cp: coverpoint value iff (point == PILOT_POINT_COMMIT) {
      bins while_locked           = {1};
      bins unchanged_while_locked = {2};
    }

    reset_cp: coverpoint value iff (point == PILOT_POINT_RESET) {
      bins during_scan  = {1};
      bins while_locked = {2};
    }

    lock_cp: coverpoint value iff (point == PILOT_POINT_LOCK) {
      bins both_same_word = {1};
    }
  endgroup
  // verilog_format: on

  function new();
    apb_cg        = new();
    command_cg    = new();
    reset_cg      = new();
    word_cg       = new();
    counter_cg    = new();
    stats_cg      = new();
    irq_cg        = new();
    sweep_cg      = new();
    dbp_enable_cg = new();
    dbp_word_cg   = new();
    dbp_limit_cg  = new();
    pilot_cg      = new();
  endfunction

  // get_inst_coverage() is not reliable in Verilator, so the bins are read
  // from the coverage file after the run
  function void report();
    string path;
    if ($value$plusargs("verilator+coverage+file+%s", path))
      tb_info($sformatf("coverage: bins written to %s", path));
    else tb_info("coverage: no coverage file named for this run");
  endfunction
endclass
