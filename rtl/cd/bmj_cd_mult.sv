// ============================================================================
// bmj_cd_mult.sv
// Coefficient banks and dispersion multiplier, both polarizations
// ============================================================================

module bmj_cd_mult
  import bmj_pkg::*;
  import bmj_cd_pkg::*;
#(
    parameter int POINTS = 1024,
    parameter int BIN_LANES = FFT_LANES
) (
    input  logic                        clk,
    // The bound checker samples the reset in its disable condition
    // verilator lint_off SYNCASYNCNET
    input  logic                        rst_n,
    // verilator lint_on SYNCASYNCNET
    input  bank_wr_t                    in_bank,
    input  logic                        in_ready,
    output logic                        out_taken,
    input  logic                        in_valid,
    input  logic                        in_first,
    input  cpx_t        [BIN_LANES-1:0] in_x,
    input  cpx_t        [BIN_LANES-1:0] in_y,
    output logic                        out_valid,
    output logic                        out_first,
    output cpx_t        [BIN_LANES-1:0] out_x,
    output cpx_t        [BIN_LANES-1:0] out_y,
    output logic                        out_bank_valid,
    output logic signed [   DISP_W-1:0] out_disp_active,
    output logic                        out_bank_swap
);

  localparam int LOG2N = $clog2(POINTS);
  localparam int BANK_SIZE = POINTS / 2 + 1;
  localparam int BLOCK_CLOCKS = POINTS / BIN_LANES;
  localparam int CLOCK_W = (BLOCK_CLOCKS > 1) ? $clog2(BLOCK_CLOCKS) : 1;
  localparam int MULT_W = 2 * SAMPLE_W;
  localparam int SUM_W = MULT_W + 1;
  localparam int POLS = 2;

  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (COEF_FRAC - 1);
  localparam logic signed [SUM_W-COEF_FRAC-1:0] SAMPLE_HIGH = (SUM_W - COEF_FRAC)'(32767);
  localparam logic signed [SUM_W-COEF_FRAC-1:0] SAMPLE_LOW = -(SUM_W - COEF_FRAC)'(32768);

  // --------------------------------------------------------------------------
  // Input stage and block position
  // --------------------------------------------------------------------------
  logic                              valid_s0;
  logic                              first_s0;
  logic [CLOCK_W-1:0]                clock_s0;
  cpx_t [   POLS-1:0][BIN_LANES-1:0] data_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
      first_s0 <= 1'b0;
      clock_s0 <= '0;
    end else begin
      valid_s0 <= in_valid;
      first_s0 <= in_first;
      if (in_first || clock_s0 == CLOCK_W'(BLOCK_CLOCKS - 1)) begin
        clock_s0 <= '0;
      end else begin
        clock_s0 <= clock_s0 + CLOCK_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    data_s0[0] <= in_x;
    data_s0[1] <= in_y;
  end

  // --------------------------------------------------------------------------
  // Bank select and swap
  // --------------------------------------------------------------------------
  // The bank is chosen as the first word of a block is read, and every later
  // word of the block reads the same one. Once swapped, the old bank has no
  // reader left, because the coefficients of words in flight are registered.
  logic                     active_q;
  logic                     active_valid_q;
  logic                     swap_s0;
  logic                     read_bank_s0;
  logic                     read_valid_s0;
  logic signed [DISP_W-1:0] swap_disp_s0;

  assign swap_s0       = first_s0 && in_ready;
  assign read_bank_s0  = swap_s0 ? !active_q : active_q;
  assign read_valid_s0 = swap_s0 || active_valid_q;
  assign swap_disp_s0  = in_bank.disp;
  assign out_taken     = swap_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      active_valid_q <= 1'b0;
    end else if (swap_s0) begin
      active_q       <= !active_q;
      active_valid_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Coefficient banks
  // --------------------------------------------------------------------------
  cpx_t [1:0][BANK_SIZE-1:0] bank_q;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar m = 0; m < BANK_SIZE; m++) begin : g_entry
      localparam int Step = m / GEN_LANES;
      localparam int Lane = m % GEN_LANES;
      logic write_enable;

      assign write_enable = in_bank.valid && (active_q != 1'(b)) && (in_bank.step == STEP_W'(Step));

      always_ff @(posedge clk) begin
        if (write_enable) begin
          bank_q[b][m] <= in_bank.data[Lane];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Coefficient read
  // --------------------------------------------------------------------------
  logic                                       valid_s1;
  logic                                       first_s1;
  logic                                       swap_s1;
  logic signed [   DISP_W-1:0]                disp_s1;
  cpx_t        [     POLS-1:0][BIN_LANES-1:0] data_s1;
  cpx_t        [BIN_LANES-1:0]                coef_s1;

  for (genvar l = 0; l < BIN_LANES; l++) begin : g_read
    cpx_t [BLOCK_CLOCKS-1:0][1:0] candidate;
    cpx_t                         coef_read;

    for (genvar c = 0; c < BLOCK_CLOCKS; c++) begin : g_clock
      localparam int Entry = bank_index(c * BIN_LANES + l, LOG2N);
      assign candidate[c][0] = bank_q[0][Entry];
      assign candidate[c][1] = bank_q[1][Entry];
    end

    if (BLOCK_CLOCKS > 1) begin : g_mux
      assign coef_read = candidate[clock_s0][read_bank_s0];
    end else begin : g_single
      assign coef_read = candidate[0][read_bank_s0];
    end

    always_ff @(posedge clk) begin
      coef_s1[l] <= read_valid_s0 ? coef_read : COEF_UNITY;
    end
  end

  // --------------------------------------------------------------------------
  // Complex multiply
  // --------------------------------------------------------------------------
  logic                                    valid_s2;
  logic                                    first_s2;
  logic                                    swap_s2;
  logic signed [DISP_W-1:0]                disp_s2;
  logic                                    valid_s3;
  logic                                    first_s3;
  logic                                    swap_s3;
  logic signed [DISP_W-1:0]                disp_s3;
  cpx_t        [  POLS-1:0][BIN_LANES-1:0] data_s4;

  always_ff @(posedge clk) begin
    data_s1 <= data_s0;
    disp_s1 <= swap_disp_s0;
    disp_s2 <= disp_s1;
    disp_s3 <= disp_s2;
  end

  for (genvar p = 0; p < POLS; p++) begin : g_pol
    for (genvar l = 0; l < BIN_LANES; l++) begin : g_lane
      logic signed [SAMPLE_W-1:0] data_re_s1;
      logic signed [SAMPLE_W-1:0] data_im_s1;
      logic signed [SAMPLE_W-1:0] coef_re_s1;
      logic signed [SAMPLE_W-1:0] coef_im_s1;
      logic signed [  MULT_W-1:0] real_real_s2;
      logic signed [  MULT_W-1:0] imag_imag_s2;
      logic signed [  MULT_W-1:0] real_imag_s2;
      logic signed [  MULT_W-1:0] imag_real_s2;
      logic signed [   SUM_W-1:0] sum_re_s3;
      logic signed [   SUM_W-1:0] sum_im_s3;
      logic signed [   SUM_W-1:0] shifted_re;
      logic signed [   SUM_W-1:0] shifted_im;

      assign data_re_s1 = data_s1[p][l].re;
      assign data_im_s1 = data_s1[p][l].im;
      assign coef_re_s1 = coef_s1[l].re;
      assign coef_im_s1 = coef_s1[l].im;

      always_ff @(posedge clk) begin
        real_real_s2 <= data_re_s1 * coef_re_s1;
        imag_imag_s2 <= data_im_s1 * coef_im_s1;
        real_imag_s2 <= data_re_s1 * coef_im_s1;
        imag_real_s2 <= data_im_s1 * coef_re_s1;
      end

      // Round half up, then drop COEF_FRAC bits
      always_ff @(posedge clk) begin
        sum_re_s3 <= SUM_W'(real_real_s2) - SUM_W'(imag_imag_s2) + ROUND_HALF;
        sum_im_s3 <= SUM_W'(real_imag_s2) + SUM_W'(imag_real_s2) + ROUND_HALF;
      end

      assign shifted_re = sum_re_s3 >>> COEF_FRAC;
      assign shifted_im = sum_im_s3 >>> COEF_FRAC;

      // Saturate to the sample width
      always_ff @(posedge clk) begin
        if (shifted_re > SUM_W'(SAMPLE_HIGH)) begin
          data_s4[p][l].re <= SAMPLE_W'(SAMPLE_HIGH);
        end else if (shifted_re < SUM_W'(SAMPLE_LOW)) begin
          data_s4[p][l].re <= SAMPLE_W'(SAMPLE_LOW);
        end else begin
          data_s4[p][l].re <= SAMPLE_W'(shifted_re);
        end

        if (shifted_im > SUM_W'(SAMPLE_HIGH)) begin
          data_s4[p][l].im <= SAMPLE_W'(SAMPLE_HIGH);
        end else if (shifted_im < SUM_W'(SAMPLE_LOW)) begin
          data_s4[p][l].im <= SAMPLE_W'(SAMPLE_LOW);
        end else begin
          data_s4[p][l].im <= SAMPLE_W'(shifted_im);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Control pipeline and status
  // --------------------------------------------------------------------------
  logic                     valid_s4;
  logic                     first_s4;
  logic                     swap_s4;
  logic                     bank_valid_q;
  logic signed [DISP_W-1:0] disp_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      first_s1 <= 1'b0;
      swap_s1  <= 1'b0;
      valid_s2 <= 1'b0;
      first_s2 <= 1'b0;
      swap_s2  <= 1'b0;
      valid_s3 <= 1'b0;
      first_s3 <= 1'b0;
      swap_s3  <= 1'b0;
      valid_s4 <= 1'b0;
      first_s4 <= 1'b0;
      swap_s4  <= 1'b0;
    end else begin
      valid_s1 <= valid_s0;
      first_s1 <= first_s0;
      swap_s1  <= swap_s0;
      valid_s2 <= valid_s1;
      first_s2 <= first_s1;
      swap_s2  <= swap_s1;
      valid_s3 <= valid_s2;
      first_s3 <= first_s2;
      swap_s3  <= swap_s2;
      valid_s4 <= valid_s3;
      first_s4 <= first_s3;
      swap_s4  <= swap_s3;
    end
  end

  // Status follows the block leaving the output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_valid_q  <= 1'b0;
      disp_active_q <= '0;
    end else if (swap_s3) begin
      bank_valid_q  <= 1'b1;
      disp_active_q <= disp_s3;
    end
  end

  assign out_valid       = valid_s4;
  assign out_first       = first_s4;
  assign out_x           = data_s4[0];
  assign out_y           = data_s4[1];
  assign out_bank_valid  = bank_valid_q;
  assign out_disp_active = disp_active_q;
  assign out_bank_swap   = swap_s4;

endmodule
