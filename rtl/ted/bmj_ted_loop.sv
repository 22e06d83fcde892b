// ============================================================================
// bmj_ted_loop.sv
// Proportional-integral timing loop and synthesizer word
// ============================================================================

module bmj_ted_loop
  import bmj_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      cfg_loop_en,
    input  logic        [        3:0] cfg_kp_shift,
    input  logic        [        3:0] cfg_ki_shift,
    input  logic                      in_valid,
    input  logic signed [PHASE_W-1:0] in_tau,
    output logic        [SYNTH_W-1:0] out_word
);

  localparam int FRAC_W = 16;
  localparam int TERM_W = PHASE_W + FRAC_W + 1;
  localparam int SUM_W = TERM_W + 2;
  localparam int WORD_MAX = (1 << SYNTH_W) - 1;

  // Integral limit of half the word range
  localparam logic signed [TERM_W-1:0] INTEG_MAX = TERM_W'(1) <<< (SYNTH_W - 1 + FRAC_W);

  // --------------------------------------------------------------------------
  // Proportional term and integrator
  // --------------------------------------------------------------------------
  logic signed [TERM_W-1:0] tau_scaled;
  logic signed [TERM_W-1:0] integ_step;
  logic signed [  TERM_W:0] integ_next;
  logic signed [TERM_W-1:0] integ_q;
  logic signed [TERM_W-1:0] prop_q;
  logic                     update_q;

  assign tau_scaled = TERM_W'(in_tau) <<< FRAC_W;
  assign integ_step = tau_scaled >>> cfg_ki_shift;
  assign integ_next = (TERM_W + 1)'(integ_q) + (TERM_W + 1)'(integ_step);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_q  <= '0;
      prop_q   <= '0;
      update_q <= 1'b0;
    end else begin
      update_q <= in_valid && cfg_loop_en;
      if (in_valid && cfg_loop_en) begin
        prop_q <= tau_scaled >>> cfg_kp_shift;
        if (integ_next > (TERM_W + 1)'(INTEG_MAX)) begin
          integ_q <= INTEG_MAX;
        end else if (integ_next < -(TERM_W + 1)'(INTEG_MAX)) begin
          integ_q <= -INTEG_MAX;
        end else begin
          integ_q <= TERM_W'(integ_next);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Word, mid-scale plus the rounded filter output
  // --------------------------------------------------------------------------
  // Each stage also checks the enable, so the word never moves while the loop is off
  logic signed [SUM_W-1:0] filter_sum;
  logic signed [SUM_W-1:0] word_offset_q;
  logic                    offset_update_q;
  logic signed [SUM_W-1:0] word_next;

  assign filter_sum = SUM_W'(prop_q) + SUM_W'(integ_q) + SUM_W'(1 << (FRAC_W - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_offset_q   <= '0;
      offset_update_q <= 1'b0;
    end else begin
      offset_update_q <= update_q && cfg_loop_en;
      if (update_q && cfg_loop_en) begin
        word_offset_q <= filter_sum >>> FRAC_W;
      end
    end
  end

  assign word_next = word_offset_q + SUM_W'(SYNTH_MID);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_word <= SYNTH_MID;
    end else if (offset_update_q && cfg_loop_en) begin
      if (word_next > SUM_W'(WORD_MAX)) begin
        out_word <= SYNTH_W'(WORD_MAX);
      end else if (word_next < 0) begin
        out_word <= '0;
      end else begin
        out_word <= SYNTH_W'(word_next);
      end
    end
  end

endmodule
