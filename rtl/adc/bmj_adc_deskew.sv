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
    input  logic                           in_valid,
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
  logic [DESKEW_W-1:0]            delay_q;
  logic [  FINE_W-1:0]            fine_shift;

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
    delay_q          <= cfg_deskew;
  end

  assign fine_shift = delay_q[FINE_W-1:0];

  // --------------------------------------------------------------------------
  // Valid marks of the coarse word and the words before it
  // --------------------------------------------------------------------------
  // The marks have no reset, because they select the sample masks across the
  // lane. Each loads the input valid mark as its word leaves the input
  // register, which is the mask that the word would have taken there.
  logic [HISTORY:0] word_valid_q;

  always_ff @(posedge clk) begin
    word_valid_q <= {word_valid_q[HISTORY-1:0], in_valid};
  end

  // --------------------------------------------------------------------------
  // Fine step, one sample at a time
  // --------------------------------------------------------------------------
  logic [SAMPLES-1:0][ADC_W-1:0] fine_samples_d;
  logic [SAMPLES-1:0]            sample_valid_d;

  always_comb begin
    for (int j = 0; j < SAMPLES; j++) begin
      fine_samples_d[j] = coarse_samples_q[j+FINE_SPAN-1];
      for (int b = 1; b < FINE_SPAN; b++) begin
        if (fine_shift == FINE_W'(b)) begin
          fine_samples_d[j] = coarse_samples_q[j+FINE_SPAN-1-b];
        end
      end
    end
  end

  // Output sample j is input sample j - delay, which lies m words back for
  // delay - j above (m - 1) * SAMPLES
  always_comb begin
    for (int j = 0; j < SAMPLES; j++) begin
      sample_valid_d[j] = word_valid_q[0];
      for (int m = 1; m <= HISTORY; m++) begin
        if (int'(delay_q) > j + (m - 1) * SAMPLES) begin
          sample_valid_d[j] = word_valid_q[m];
        end
      end
    end
  end

  // Samples of words that were not valid leave as zeros
  always_ff @(posedge clk) begin
    for (int j = 0; j < SAMPLES; j++) begin
      out_samples[j] <= sample_valid_d[j] ? fine_samples_d[j] : '0;
    end
  end

endmodule
