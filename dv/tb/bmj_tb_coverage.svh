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
  RESET_PIN,
  RESET_SOFT,
  RESET_BOTH,
  RESET_GLOBAL
} reset_kind_e;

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
  // verilog_format: on

  function new();
    apb_cg     = new();
    command_cg = new();
    reset_cg   = new();
    word_cg    = new();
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
