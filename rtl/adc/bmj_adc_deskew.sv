// ============================================================================
// bmj_adc_deskew.sv
// Static sample delay of one ADC lane
// ============================================================================

module bmj_adc_deskew
  import bmj_pkg::*;
#(
    parameter int SAMPLES = LANES
) (
    input  logic                           clk,
    input  logic [DESKEW_W-1:0]            cfg_deskew,
    input  logic [ SAMPLES-1:0][ADC_W-1:0] in_samples,
    output logic [ SAMPLES-1:0][ADC_W-1:0] out_samples
);

  localparam int FINE_W = 4;
  localparam int FINE_SPAN = 1 << FINE_W;
  localparam int COARSE_W = DESKEW_W - FINE_W;
  localparam int COARSE_CNT = 1 << COARSE_W;
  localparam int DELAY_MAX = (1 << DESKEW_W) - 1;
  localparam int WINDOW = SAMPLES + FINE_SPAN - 1;

  // Words held back, enough for the longest delay at any word width
  localparam int HISTORY = (DELAY_MAX + SAMPLES - 1) / SAMPLES;
  localparam int HISTORY_SAMPLES = HISTORY * SAMPLES;
  localparam int BASE = HISTORY_SAMPLES - (FINE_SPAN - 1);

  // --------------------------------------------------------------------------
  // Previous words and joined window
  // --------------------------------------------------------------------------
  logic [        HISTORY_SAMPLES-1:0][ADC_W-1:0] prev_samples_q;
  logic [HISTORY_SAMPLES+SAMPLES-1:0][ADC_W-1:0] joined_samples;

  always_ff @(posedge clk) begin
    prev_samples_q <= joined_samples[HISTORY_SAMPLES+SAMPLES-1:SAMPLES];
  end

  assign joined_samples = {in_samples, prev_samples_q};

  // --------------------------------------------------------------------------
  // Coarse step, 16 samples at a time
  // --------------------------------------------------------------------------
  logic [COARSE_W-1:0]            coarse_shift;
  logic [  WINDOW-1:0][ADC_W-1:0] coarse_samples_d;
  logic [  WINDOW-1:0][ADC_W-1:0] coarse_samples_q;
  logic [  FINE_W-1:0]            fine_shift_q;

  assign coarse_shift = cfg_deskew[DESKEW_W-1:FINE_W];

  always_comb begin
    for (int m = 0; m < WINDOW; m++) begin
      coarse_samples_d[m] = joined_samples[BASE+m];
      for (int a = 1; a < COARSE_CNT; a++) begin
        if (coarse_shift == COARSE_W'(a)) begin
          coarse_samples_d[m] = joined_samples[BASE-FINE_SPAN*a+m];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    coarse_samples_q <= coarse_samples_d;
    fine_shift_q     <= cfg_deskew[FINE_W-1:0];
  end

  // --------------------------------------------------------------------------
  // Fine step, one sample at a time
  // --------------------------------------------------------------------------
  logic [SAMPLES-1:0][ADC_W-1:0] fine_samples_d;

  always_comb begin
    for (int j = 0; j < SAMPLES; j++) begin
      fine_samples_d[j] = coarse_samples_q[j+FINE_SPAN-1];
      for (int b = 1; b < FINE_SPAN; b++) begin
        if (fine_shift_q == FINE_W'(b)) begin
          fine_samples_d[j] = coarse_samples_q[j+FINE_SPAN-1-b];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    out_samples <= fine_samples_d;
  end

endmodule
