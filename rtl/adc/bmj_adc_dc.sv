// ============================================================================
// bmj_adc_dc.sv
// DC estimate and removal for one ADC lane
// ============================================================================

module bmj_adc_dc
  import bmj_pkg::*;
#(
    parameter int SAMPLES  = LANES,
    parameter int DC_OUT_W = ADC_W + 6,
    parameter int DC_W     = ADC_W + 16
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    cfg_dc_en,
    input  logic        [        3:0]               cfg_dc_shift,
    input  logic        [SAMPLES-1:0][   ADC_W-1:0] in_samples,
    input  logic                                    in_clean,
    output logic signed [SAMPLES-1:0][DC_OUT_W-1:0] out_samples,
    output logic signed [   DC_W-1:0]               out_level
);

  localparam int DC_FRAC = DC_W - ADC_W;
  localparam int SUM_W = ADC_W + $clog2(SAMPLES);
  localparam int SUB_W = ADC_W + 5;
  localparam int SUB_SHIFT = DC_FRAC - 4;

  // --------------------------------------------------------------------------
  // Word sum
  // --------------------------------------------------------------------------
  logic signed [SUM_W-1:0] word_sum;
  logic                    word_sum_clean;

  bmj_sum_tree #(
      .TERMS(SAMPLES),
      .IN_W (ADC_W),
      .TAG_W(1)
  ) u_sum (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_terms(in_samples),
      .in_tag  (in_clean),
      .out_sum (word_sum),
      .out_tag (word_sum_clean)
  );

  // --------------------------------------------------------------------------
  // Reset mark
  // --------------------------------------------------------------------------
  // Set by the reset and cleared at the first clock edge after it. The
  // registers without reset below load their reset values while it is set,
  // so they hold them from that edge on even if the clock stopped in reset.
  (* keep *) logic reset_mark_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_mark_q <= 1'b1;
    end else begin
      reset_mark_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Level update, dc += (mean - dc) * 2^-shift
  // --------------------------------------------------------------------------
  logic signed [DC_W-1:0] mean_level_q;
  logic                   mean_clean_q;
  logic signed [  DC_W:0] level_error;
  logic signed [DC_W-1:0] level_step;
  logic signed [DC_W-1:0] dc_level_load;
  logic signed [DC_W-1:0] dc_level_q;

  always_ff @(posedge clk) begin
    mean_level_q <= DC_W'(word_sum) <<< (DC_FRAC - $clog2(SAMPLES));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_clean_q <= 1'b0;
    end else begin
      mean_clean_q <= word_sum_clean;
    end
  end

  // The update and the subtraction read a copy of the level without reset,
  // so that the clear pin of the level heads no adder. Both registers load
  // the same value in every clock after the reset mark has cleared.
  (* keep *) logic signed [DC_W-1:0] dc_copy_q;

  assign level_error   = (DC_W + 1)'(mean_level_q) - (DC_W + 1)'(dc_copy_q);
  assign level_step    = DC_W'(level_error >>> cfg_dc_shift);
  assign dc_level_load = (mean_clean_q && cfg_dc_en) ? dc_copy_q + level_step : dc_level_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_level_q <= '0;
    end else begin
      dc_level_q <= dc_level_load;
    end
  end

  always_ff @(posedge clk) begin
    if (reset_mark_q) begin
      dc_copy_q <= '0;
    end else begin
      dc_copy_q <= dc_level_load;
    end
  end

  assign out_level = dc_level_q;

  // --------------------------------------------------------------------------
  // Subtraction
  // --------------------------------------------------------------------------
  // The rounded level has no reset, because it feeds every sample
  logic signed [SUB_W-1:0] dc_sub_q;

  always_ff @(posedge clk) begin
    if (reset_mark_q) begin
      dc_sub_q <= '0;
    end else begin
      dc_sub_q <= SUB_W'(((DC_W + 1)'(dc_copy_q) + (DC_W + 1)'(1 << (SUB_SHIFT - 1)))
                         >>> SUB_SHIFT);
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < SAMPLES; j++) begin
      out_samples[j] <= (DC_OUT_W'($signed(in_samples[j])) <<< 4) - DC_OUT_W'(dc_sub_q);
    end
  end

endmodule
