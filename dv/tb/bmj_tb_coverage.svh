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

class bmj_tb_coverage;
  int apb_samples;

  covergroup apb_cg with function sample (
      region_e region, bit write, bit error, int waits, bit in_reset
  );
    option.per_instance = 1;
    region_cp: coverpoint region;
    write_cp: coverpoint write;
    error_cp: coverpoint error;
    in_reset_cp: coverpoint in_reset;
    waits_cp: coverpoint waits {bins none = {0}; bins waited = {[1 : 4]};}
    region_write_error: cross region_cp, write_cp, error_cp;
    region_in_reset: cross region_cp, in_reset_cp;
  endgroup

  covergroup command_cg with function sample (
      bit [4:0] bits, int phase, bit in_reset, bit first_after
  );
    option.per_instance = 1;
    apply_cp: coverpoint bits[0];
    commit_cp: coverpoint bits[1];
    snapshot_cp: coverpoint bits[2];
    clear_cp: coverpoint bits[3];
    reinit_cp: coverpoint bits[4];
    phase_cp: coverpoint phase {bins phase[] = {[0 : 3]};}
    in_reset_cp: coverpoint in_reset;
    first_after_cp: coverpoint first_after;
    apply_phase: cross apply_cp, phase_cp;
    commit_phase: cross commit_cp, phase_cp;
  endgroup

  covergroup reset_cg with function sample (reset_kind_e kind, bit traffic);
    option.per_instance = 1;
    kind_cp: coverpoint kind;
    traffic_cp: coverpoint traffic;
    kind_traffic: cross kind_cp, traffic_cp;
  endgroup

  covergroup word_cg with function sample (bit [3:0] valid, bit in_reset);
    option.per_instance = 1;
    valid_cp: coverpoint valid {
      bins all_valid = {4'hF}; bins none = {4'h0}; bins partial = {[4'h1 : 4'hE]};
    }
    in_reset_cp: coverpoint in_reset;
    valid_reset: cross valid_cp, in_reset_cp;
  endgroup

  function new();
    apb_cg     = new();
    command_cg = new();
    reset_cg   = new();
    word_cg    = new();
  endfunction

  function void report();
    tb_info($sformatf(
            "coverage: APB %0.1f%%, commands %0.1f%%, resets %0.1f%%, words %0.1f%%",
            apb_cg.get_inst_coverage(),
            command_cg.get_inst_coverage(),
            reset_cg.get_inst_coverage(),
            word_cg.get_inst_coverage()
            ));
  endfunction
endclass
