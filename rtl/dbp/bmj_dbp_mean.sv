// ============================================================================
// bmj_dbp_mean.sv
// Running mean of the filtered intensity
// ============================================================================

module bmj_dbp_mean
  import bmj_pkg::*;
  import bmj_dbp_pkg::*;
#(
    parameter int SAMPLES = LANES
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic        [SAMPLES-1:0][Q_W-1:0] in_q_s8,
    input  logic                               in_valid_s8,
    output logic signed [ QBAR_W-1:0]          out_qbar_s7
);

  localparam int SUM_W = Q_W + $clog2(SAMPLES);
  localparam int TREE_STAGES = ($clog2(SAMPLES) + 1) / 2;
  localparam int WORD_SHIFT = QBAR_FRAC - $clog2(SAMPLES);
  localparam int DIFF_W = QBAR_W + 1;

  // The update of word w is in QBAR at stage 9 + TREE_STAGES, and the word
  // that reads the mean at stage 7 must see it MEAN_LAG clocks later
  localparam int READ_STAGE = STAGE_Q - 1;
  localparam int LAG_STAGES = READ_STAGE + MEAN_LAG - (STAGE_Q + TREE_STAGES + 1);

  if ((SAMPLES & (SAMPLES - 1)) != 0 || WORD_SHIFT < 0 || LAG_STAGES < 0) begin : g_bad_samples
    $error("bmj_dbp_mean: SAMPLES must be a power of 2 up to 1024");
  end

  // --------------------------------------------------------------------------
  // Word sum
  // --------------------------------------------------------------------------
  logic signed [SUM_W-1:0] word_sum;
  logic                    word_valid;

  bmj_sum_tree #(
      .TERMS(SAMPLES),
      .IN_W (Q_W),
      .TAG_W(1)
  ) u_word_sum (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_terms(in_q_s8),
      .in_tag  (in_valid_s8),
      .out_sum (word_sum),
      .out_tag (word_valid)
  );

  // --------------------------------------------------------------------------
  // First-order update, time constant 2**QBAR_FRAC words
  // --------------------------------------------------------------------------
  // The word sum times 1024 / SAMPLES is the word mean in units of
  // 2**-QBAR_FRAC of q, so reduced widths keep the time constant.
  logic signed [QBAR_W-1:0] qbar_q;
  logic signed [QBAR_W-1:0] word_mean;
  logic signed [DIFF_W-1:0] difference;
  logic signed [QBAR_W-1:0] qbar_next;
  logic signed [QBAR_W-1:0] qbar_load;

  // The update reads a copy without reset, to keep the reset of QBAR off the
  // adders. The copy loads what QBAR loads and takes the cleared QBAR at the
  // first clock of a reset, when the valid mark is already low. It is kept,
  // or synthesis joins it with QBAR.
  (* keep *)logic signed [QBAR_W-1:0] qbar_copy_q;

  assign word_mean  = QBAR_W'(word_sum) <<< WORD_SHIFT;
  assign difference = DIFF_W'(word_mean) - DIFF_W'(qbar_copy_q);
  assign qbar_next  = qbar_copy_q + QBAR_W'(difference >>> QBAR_FRAC);
  assign qbar_load  = word_valid ? qbar_next : qbar_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qbar_q <= '0;
    end else begin
      qbar_q <= qbar_load;
    end
  end

  always_ff @(posedge clk) begin
    qbar_copy_q <= qbar_load;
  end

  // --------------------------------------------------------------------------
  // Lag to the reading word
  // --------------------------------------------------------------------------
  // The lag reloads from QBAR every clock and has no reset, to keep the reset
  // off the word product. A reset clears the enable of the words in flight,
  // and the next word reads the lag after it holds the cleared QBAR.
  bmj_delay #(
      .WIDTH (QBAR_W),
      .STAGES(LAG_STAGES)
  ) u_lag (
      .clk     (clk),
      .in_data (qbar_q),
      .out_data(out_qbar_s7)
  );

endmodule
