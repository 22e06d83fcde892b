// ============================================================================
// bmj_mimo_ctrl.sv
// Update periods, mode sequencing and word tags
// ============================================================================

module bmj_mimo_ctrl
  import bmj_pkg::*;
  import bmj_mimo_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    // Only the equalizer fields of the configuration and the valid, place
    // and modulation of the sideband are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  ch_cfg_t   cfg,
    input  side_t     in_side,     // sideband of the word on the output port
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      in_restart,  // reinit, one clock ahead of its first output word
    output grad_tag_t out_tag,
    output eq_mode_e  out_mode
);

  localparam int UPDATES_W = 16;

  eq_mode_e                 mode_q;
  logic     [UPDATES_W-1:0] mode_updates_q;

  logic                     period_last;
  logic                     period_apply;
  logic     [UPDATES_W-1:0] updates_next;
  logic                     guard_now;
  logic     [          3:0] step_now;
  eq_mode_e                 mode_next;

  // --------------------------------------------------------------------------
  // Period boundary decisions
  // --------------------------------------------------------------------------
  assign period_last  = in_side.valid && (in_side.grad_pos == GRAD_POS_W'(UPD_WORDS - 1));
  assign period_apply = !cfg.mimo_freeze;

  always_comb begin
    updates_next = mode_updates_q;
    if (period_apply && (mode_updates_q != '1)) begin
      updates_next = mode_updates_q + 1'b1;
    end
  end

  assign guard_now = (mode_q == EQ_CMA) && period_apply
      && (updates_next == UPDATES_W'(GUARD_UPDATES));

  always_comb begin
    unique case (mode_q)
      EQ_CMA:  step_now = cfg.mimo_mu_cma;
      EQ_RDE:  step_now = cfg.mimo_mu_rde;
      default: step_now = cfg.mimo_mu_dd;
    endcase
  end

  // Mode code 3 is not defined and runs as DD
  always_comb begin
    mode_next = mode_q;
    if (cfg.mimo_force_en) begin
      mode_next = (cfg.mimo_force_mode == EQ_CMA || cfg.mimo_force_mode == EQ_RDE)
          ? cfg.mimo_force_mode : EQ_DD;
    end else if (mode_q == EQ_CMA && updates_next >= cfg.mimo_cma_updates) begin
      mode_next = (in_side.modulation == MOD_16QAM) ? EQ_RDE : EQ_DD;
    end else if (mode_q == EQ_RDE && updates_next >= cfg.mimo_rde_updates) begin
      mode_next = EQ_DD;
    end
  end

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q         <= EQ_CMA;
      mode_updates_q <= '0;
    end else if (in_restart) begin
      mode_q         <= EQ_CMA;
      mode_updates_q <= '0;
    end else if (period_last) begin
      mode_q         <= mode_next;
      mode_updates_q <= (mode_next != mode_q) ? '0 : updates_next;
    end
  end

  // --------------------------------------------------------------------------
  // Tag
  // --------------------------------------------------------------------------
  assign out_tag = '{
          valid: in_side.valid,
          last: period_last,
          mode: mode_q,
          modulation: in_side.modulation,
          apply: period_apply,
          guard: guard_now,
          step: step_now
      };

  assign out_mode = mode_q;

endmodule
