// ============================================================================
// bmj_est_engine.sv
// Snapshot transform, trial passes and sweep control
// ============================================================================

module bmj_est_engine
  import bmj_pkg::*;
  import bmj_est_pkg::*;
#(
    parameter int FFT_POINTS   = 1024,
    parameter int DISP_MAX     = 50000,
    parameter int ENGINE_LANES = EST_LANES
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               in_start,
    input  logic                               in_abort,
    input  logic          [     CHANNEL_W-1:0] in_channel,
    output logic                               out_read_enable,
    output logic          [CAPTURE_ADDR_W-1:0] out_read_address,
    input  capture_word_t                      in_read_data,
    output logic                               out_done,
    output logic          [     CHANNEL_W-1:0] out_channel,
    output logic signed   [        DISP_W-1:0] out_disp,
    output logic          [              31:0] out_cost,
    output logic signed   [        FREQ_W-1:0] out_freq,
    output logic          [              31:0] out_cycles,
    output logic          [   OVF_COUNT_W-1:0] out_fft_ovf,
    output logic          [   OVF_COUNT_W-1:0] out_ifft_ovf
);

  localparam int LOG2N = log2_of(FFT_POINTS);
  localparam int CLOCKS = engine_clocks(FFT_POINTS, ENGINE_LANES);
  localparam int ROWS = spectrum_rows(FFT_POINTS, ENGINE_LANES);
  localparam int ROW_W = $clog2(ROWS);  // spectrum RAM address
  localparam int HOP = hop_words(FFT_POINTS);
  localparam int SLICES = LANES / ENGINE_LANES;  // engine clocks per capture word
  localparam int SLICE_W = $clog2(SLICES);
  localparam int FFT_LATENCY = bmj_fft_pkg::fft_latency(FFT_POINTS, ENGINE_LANES, 1'b0);
  localparam int IFFT_LATENCY = bmj_fft_pkg::fft_latency(FFT_POINTS, ENGINE_LANES, 1'b1);
  localparam int READ_LATENCY = 3;  // capture RAM, channel select, slice
  localparam int MULT_LATENCY = 2;
  localparam int TRIAL_LATENCY = COEF_LATENCY + MULT_LATENCY;
  localparam logic [LOG2N_MAX-1:0] FFT_SHIFT = shift_mask(LOG2N, 1'b0);
  localparam logic [LOG2N_MAX-1:0] IFFT_SHIFT = shift_mask(LOG2N, 1'b1);
  localparam logic signed [DISP_W-1:0] DISP_HIGH = DISP_W'(DISP_MAX);
  localparam logic signed [DISP_W-1:0] DISP_LOW = -DISP_W'(DISP_MAX);
  localparam int COEF_FRAC = bmj_cd_pkg::COEF_FRAC;
  localparam int TRIAL_BLOCKS = 2 * snapshot_blocks(FFT_POINTS);
  localparam int TRIALS_MAX = 2 * DISP_MAX / COARSE_STEP + 2 * FINE_SPAN / FINE_STEP + 2;

  // The row tag holds the clock within a block in CLOCK_W bits, and a
  // capture word must give at least two engine clocks.
  localparam int LANES_W = $clog2(ENGINE_LANES);
  localparam bit LANES_OK = (ENGINE_LANES == (1 << LANES_W)) && (ENGINE_LANES >= 8) &&
      (SLICES >= 2) && (CLOCKS <= (1 << CLOCK_W));

  if (!LANES_OK) begin : g_bad_lanes
    $error("bmj_est_engine: ENGINE_LANES must be a power of 2 from 8 to 64, with N/lanes <= 32");
  end

  if (TRIAL_BLOCKS * (TRIALS_MAX + 1) >= (1 << OVF_COUNT_W)) begin : g_bad_ovf_count
    $error("bmj_est_engine: a sweep has more blocks than the saturation counts hold");
  end

  typedef enum logic [2:0] {
    IDLE,
    SNAPSHOT,
    CENTROID,
    COARSE,
    COARSE_WAIT,
    FINE,
    FINE_WAIT
  } state_e;

  // --------------------------------------------------------------------------
  // Sweep state and row counters
  // --------------------------------------------------------------------------
  state_e                    state_q;
  logic        [  ROW_W-1:0] row_q;
  logic        [CLOCK_W-1:0] clock_q;
  logic                      pol_q;
  logic        [BLOCK_W-1:0] block_q;
  state_e                    state_next;
  logic        [  ROW_W-1:0] row_next;
  logic        [CLOCK_W-1:0] clock_next;
  logic                      pol_next;
  logic        [BLOCK_W-1:0] block_next;
  logic signed [ DISP_W-1:0] disp_q;
  logic signed [ DISP_W-1:0] disp_next;
  logic signed [ DISP_W-1:0] fine_end_q;
  logic        [ FREQ_W-1:0] khat_q;
  logic        [       31:0] cycles_q;
  logic                      done_q;
  logic                      issuing;
  logic                      trial_issue;
  logic                      row_last;
  logic                      pass_last;

  logic                      centroid_valid;
  logic        [ FREQ_W-1:0] centroid_khat;
  logic                      pass_done;
  logic                      pass_done_copy;
  logic                      pass_fine;
  logic signed [ DISP_W-1:0] min_disp;
  // The cost bits below the reported scale only take part in the comparisons
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ COST_W-1:0] min_cost;
  /* verilator lint_on UNUSEDSIGNAL */

  // The wide logic of the sweep reads a copy of the state without reset, so
  // that no clear arc starts it. Only the next state, the done pulse and the
  // valid marks read the state itself. The copy is kept, or synthesis merges
  // it into the state.
  (* keep *)state_e                    state_copy_q;

  assign trial_issue = (state_q == COARSE) || (state_q == FINE);
  assign issuing = (state_copy_q == SNAPSHOT) || (state_copy_q == COARSE) || (state_copy_q == FINE);
  assign row_last = (row_q == ROW_W'(ROWS - 1));
  assign pass_last = (state_copy_q == FINE) ? (disp_q >= fine_end_q) : (disp_q >= DISP_HIGH);

  // Fine window around the coarse minimum, clipped to the range
  logic signed [DISP_W:0] fine_low;
  logic signed [DISP_W:0] fine_high;

  assign fine_low  = (DISP_W + 1)'(min_disp) - (DISP_W + 1)'(FINE_SPAN);
  assign fine_high = (DISP_W + 1)'(min_disp) + (DISP_W + 1)'(FINE_SPAN);

  // Trial dispersion: coarse from -DISP_MAX, fine from the clipped window.
  // An abort needs no hold here, because every word of the sweep is loaded
  // again before the next sweep reads it.
  always_comb begin
    disp_next = disp_q;
    case (state_copy_q)
      CENTROID: begin
        if (centroid_valid) begin
          disp_next = DISP_LOW;
        end
      end
      COARSE: begin
        if (row_last && !pass_last) begin
          disp_next = disp_q + DISP_W'(COARSE_STEP);
        end
      end
      COARSE_WAIT: begin
        if (pass_done_copy && !pass_fine) begin
          disp_next = (fine_low < (DISP_W + 1)'(DISP_LOW)) ? DISP_LOW : DISP_W'(fine_low);
        end
      end
      FINE: begin
        if (row_last && !pass_last) begin
          disp_next = disp_q + DISP_W'(FINE_STEP);
        end
      end
      default: begin
      end
    endcase
  end

  // Row walk of the next clock: clock within block, polarization, block
  always_comb begin
    row_next   = row_q;
    clock_next = clock_q;
    pol_next   = pol_q;
    block_next = block_q;
    if ((state_copy_q == IDLE) && in_start) begin
      row_next   = '0;
      clock_next = '0;
      pol_next   = 1'b0;
      block_next = '0;
    end else if (issuing) begin
      if (row_last) begin
        row_next   = '0;
        clock_next = '0;
        pol_next   = 1'b0;
        block_next = '0;
      end else begin
        row_next = row_q + 1'b1;
        if (clock_q == CLOCK_W'(CLOCKS - 1)) begin
          clock_next = '0;
          pol_next   = !pol_q;
          if (pol_q) begin
            block_next = block_q + 1'b1;
          end
        end else begin
          clock_next = clock_q + 1'b1;
        end
      end
    end
  end

  // Sweep state of the next clock
  always_comb begin
    state_next = state_q;
    if (in_abort) begin
      state_next = IDLE;
    end else begin
      case (state_q)
        IDLE: begin
          if (in_start) begin
            state_next = SNAPSHOT;
          end
        end
        SNAPSHOT: begin
          if (row_last) begin
            state_next = CENTROID;
          end
        end
        CENTROID: begin
          if (centroid_valid) begin
            state_next = COARSE;
          end
        end
        COARSE: begin
          if (row_last && pass_last) begin
            state_next = COARSE_WAIT;
          end
        end
        COARSE_WAIT: begin
          if (pass_done && !pass_fine) begin
            state_next = FINE;
          end
        end
        FINE: begin
          if (row_last && pass_last) begin
            state_next = FINE_WAIT;
          end
        end
        default: begin
          if (pass_done && pass_fine) begin
            state_next = IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= IDLE;
      done_q  <= 1'b0;
    end else begin
      state_q <= state_next;
      done_q  <= !in_abort && (state_q == FINE_WAIT) && pass_done && pass_fine;
    end
  end

  // The copy loads what the state loads. The start and the abort are low in
  // reset, so the two agree from the first edge in reset or after it.
  always_ff @(posedge clk) begin
    state_copy_q <= state_next;
  end

  // The row walk, the trial dispersion and the sweep words have no reset.
  // The start loads the row walk and the clock count, and each other word is
  // loaded before the state that reads it.
  always_ff @(posedge clk) begin
    row_q    <= row_next;
    clock_q  <= clock_next;
    pol_q    <= pol_next;
    block_q  <= block_next;
    disp_q   <= disp_next;
    cycles_q <= ((state_copy_q == IDLE) && in_start) ? 32'd1 : cycles_q + 1'b1;
    if ((state_copy_q == CENTROID) && centroid_valid) begin
      khat_q <= centroid_khat;
    end
    if ((state_copy_q == COARSE_WAIT) && pass_done_copy && !pass_fine) begin
      fine_end_q <= (fine_high > (DISP_W + 1)'(DISP_HIGH)) ? DISP_HIGH : DISP_W'(fine_high);
    end
  end

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------
  logic        [  CHANNEL_W-1:0] result_channel_q;
  logic signed [     DISP_W-1:0] result_disp_q;
  logic        [           31:0] result_cost_q;
  logic        [           31:0] result_cycles_q;
  logic        [OVF_COUNT_W-1:0] result_fft_ovf_q;
  logic        [OVF_COUNT_W-1:0] result_ifft_ovf_q;
  logic        [OVF_COUNT_W-1:0] fft_ovf_count_q;
  logic        [OVF_COUNT_W-1:0] ifft_ovf_count_q;

  always_ff @(posedge clk) begin
    if ((state_copy_q == FINE_WAIT) && pass_done_copy && pass_fine) begin
      result_channel_q  <= in_channel;
      result_disp_q     <= min_disp;
      result_cost_q     <= (|min_cost[COST_W-1:COST_SHIFT+32]) ? '1 : min_cost[COST_SHIFT+:32];
      // Counted to the clock in which the channel's done leaves the unit
      result_cycles_q   <= cycles_q + 32'd2;
      result_fft_ovf_q  <= fft_ovf_count_q;
      result_ifft_ovf_q <= ifft_ovf_count_q;
    end
  end

  assign out_done     = done_q;
  assign out_channel  = result_channel_q;
  assign out_disp     = result_disp_q;
  assign out_cost     = result_cost_q;
  assign out_freq     = khat_q;
  assign out_cycles   = result_cycles_q;
  assign out_fft_ovf  = result_fft_ovf_q;
  assign out_ifft_ovf = result_ifft_ovf_q;

  // --------------------------------------------------------------------------
  // Row tag
  // --------------------------------------------------------------------------
  row_tag_t issue_tag;

  always_comb begin
    issue_tag             = '0;
    issue_tag.valid       = issuing;
    issue_tag.channel     = in_channel;
    issue_tag.pol         = pol_q;
    issue_tag.clock       = clock_q;
    issue_tag.trial_first = (row_q == '0);
    issue_tag.trial_last  = row_last;
    issue_tag.fine        = (state_copy_q == FINE);
    issue_tag.pass_last   = pass_last;
    issue_tag.disp        = disp_q;
  end

  // --------------------------------------------------------------------------
  // Snapshot read
  // --------------------------------------------------------------------------
  logic                             snapshot_issue;
  logic          [     SLICE_W-1:0] slice_s1;
  logic          [     SLICE_W-1:0] slice_s2;
  logic                             snapshot_pol_s1;
  logic                             snapshot_pol_s2;
  capture_word_t                    capture_word_s2;
  cpx_t          [ENGINE_LANES-1:0] fft_in_s3;
  logic          [READ_LATENCY-1:1] snapshot_issue_q;
  logic                             snapshot_issue_s3;
  row_tag_t                         read_tag_s3;

  // The valid of the last stage comes from snapshot_issue_s3
  /* verilator lint_off UNUSEDSIGNAL */
  row_tag_t      [  READ_LATENCY:1] read_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */

  narrow_t       [ENGINE_LANES-1:0] slice_samples_s2;

  always_comb begin
    for (int l = 0; l < ENGINE_LANES; l++) begin
      slice_samples_s2[l] = capture_word_s2[snapshot_pol_s2][int'(slice_s2)*ENGINE_LANES+l];
    end
  end

  assign snapshot_issue = (state_q == SNAPSHOT);

  logic                      read_enable_q;
  logic [CAPTURE_ADDR_W-1:0] read_address_q;

  // The capture RAM enable is a copy without reset of the snapshot state, so
  // that no clear arc crosses to the RAM pins. It loads what state_q loads,
  // and so matches it from the first edge in reset.
  always_ff @(posedge clk) begin
    read_enable_q <= (state_next == SNAPSHOT);
    read_address_q <= CAPTURE_ADDR_W'(int'(block_next) * HOP + int'(clock_next[CLOCK_W-1:SLICE_W]));
  end

  assign out_read_enable  = read_enable_q;
  assign out_read_address = read_address_q;

  always_ff @(posedge clk) begin
    slice_s1        <= clock_q[SLICE_W-1:0];
    slice_s2        <= slice_s1;
    snapshot_pol_s1 <= pol_q;
    snapshot_pol_s2 <= snapshot_pol_s1;
    capture_word_s2 <= in_read_data;
    for (int l = 0; l < ENGINE_LANES; l++) begin
      fft_in_s3[l].re <= SAMPLE_W'(slice_samples_s2[l].re) <<< CAPTURE_SHIFT;
      fft_in_s3[l].im <= SAMPLE_W'(slice_samples_s2[l].im) <<< CAPTURE_SHIFT;
    end
  end

  // Only the valid of a row tag is reset. Every other field is read under it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_issue_q <= '0;
    end else begin
      snapshot_issue_q <= {snapshot_issue_q[READ_LATENCY-2:1], snapshot_issue};
    end
  end

  // The last valid has no reset, because it heads the lane selects of the
  // transform's first stage. It reloads from the cleared stage before, and so
  // is low from the first edge in reset.
  always_ff @(posedge clk) begin
    snapshot_issue_s3 <= snapshot_issue_q[READ_LATENCY-1];
    read_tag_q        <= {read_tag_q[READ_LATENCY-1:1], issue_tag};
  end

  always_comb begin
    read_tag_s3       = read_tag_q[READ_LATENCY];
    read_tag_s3.valid = snapshot_issue_s3;
  end

  // --------------------------------------------------------------------------
  // Forward transform
  // --------------------------------------------------------------------------
  // Block marks come from the row tag, so the transform's own first mark is
  // left open
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        fft_out_first;
  row_tag_t                    fft_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        fft_out_valid;
  logic                        fft_out_ovf;
  cpx_t     [ENGINE_LANES-1:0] fft_out_data;
  logic                        fft_live;

  bmj_fft #(
      .POINTS (FFT_POINTS),
      .LANES  (ENGINE_LANES),
      .INVERSE(1'b0)
  ) u_fft (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_tag_s3.valid),
      .in_first (read_tag_s3.valid && (read_tag_s3.clock == '0)),
      .in_shift (FFT_SHIFT),
      .in_data  (fft_in_s3),
      .out_valid(fft_out_valid),
      .out_first(fft_out_first),
      .out_ovf  (fft_out_ovf),
      .out_data (fft_out_data)
  );

  bmj_delay #(
      .WIDTH ($bits(row_tag_t)),
      .STAGES(FFT_LATENCY)
  ) u_fft_tag (
      .clk     (clk),
      .in_data (read_tag_s3),
      .out_data(fft_tag)
  );

  // Words of an aborted sweep drain without a writer. The transform's output
  // valid is low in reset, so the copy of the state serves here.
  assign fft_live = fft_out_valid && fft_tag.valid && (fft_tag.channel == in_channel) &&
      ((state_copy_q == SNAPSHOT) || (state_copy_q == CENTROID));

  // --------------------------------------------------------------------------
  // Spectrum RAM
  // --------------------------------------------------------------------------
  logic [ROW_W-1:0] spectrum_write_row_q;
  logic spectrum_write_s1;
  cpx_t [ENGINE_LANES-1:0] spectrum_write_data_s1;
  logic [COEF_LATENCY-3:0] spectrum_read_line_q;
  logic [COEF_LATENCY-3:0][ROW_W-1:0] spectrum_row_line_q;
  logic spectrum_read;
  logic [ROW_W-1:0] spectrum_read_row;
  cpx_t [ENGINE_LANES-1:0] spectrum_read_data;
  cpx_t [ENGINE_LANES-1:0] spectrum_word_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spectrum_read_line_q <= '0;
    end else begin
      spectrum_read_line_q <= {spectrum_read_line_q[COEF_LATENCY-4:0], trial_issue};
    end
  end

  // The write row has no reset, because the start clears it before the first
  // live word
  always_ff @(posedge clk) begin
    if (in_start) begin
      spectrum_write_row_q <= '0;
    end else if (spectrum_write_s1) begin
      spectrum_write_row_q <= spectrum_write_row_q + 1'b1;
    end
  end

  // Live words are written a clock late, so that the RAM's pins are driven by a
  // register without reset and not through fft_live from the cleared state,
  // channel and valid registers. The first trial read comes long after.
  always_ff @(posedge clk) begin
    spectrum_write_s1      <= fft_live;
    spectrum_write_data_s1 <= fft_out_data;
  end

  // The RAM read is delayed so that its registered word meets the
  // coefficients. The word is registered because the RAM's output select has
  // a reset, and its clear arc would otherwise start the trial multiply.
  always_ff @(posedge clk) begin
    spectrum_row_line_q <= {spectrum_row_line_q[COEF_LATENCY-4:0], row_q};
    spectrum_word_s6    <= spectrum_read_data;
  end

  assign spectrum_read     = spectrum_read_line_q[COEF_LATENCY-3];
  assign spectrum_read_row = spectrum_row_line_q[COEF_LATENCY-3];

  bmj_ram_sp #(
      .DEPTH(1 << ROW_W),
      .WIDTH(ENGINE_LANES * $bits(cpx_t))
  ) u_spectrum (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_enable    (spectrum_write_s1 || spectrum_read),
      .in_write     (spectrum_write_s1),
      .in_address   (spectrum_write_s1 ? spectrum_write_row_q : spectrum_read_row),
      .in_write_data(spectrum_write_data_s1),
      .out_read_data(spectrum_read_data)
  );

  // --------------------------------------------------------------------------
  // Coefficients
  // --------------------------------------------------------------------------
  // Coefficient marks and per-trial costs are observed by the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    coef_valid;
  logic                    coef_centroid;
  /* verilator lint_on UNUSEDSIGNAL */
  cpx_t [ENGINE_LANES-1:0] coef;

  // The clock select reads the tag's own valid, not fft_live, so that no clear
  // arc reaches the bin tables. The two agree on every row that is used.
  bmj_est_coef #(
      .POINTS      (FFT_POINTS),
      .ENGINE_LANES(ENGINE_LANES)
  ) u_coef (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (fft_live || trial_issue),
      .in_centroid (fft_live),
      .in_clock    (fft_tag.valid ? fft_tag.clock : clock_q),
      .in_disp     (disp_q),
      .in_khat     (khat_q),
      .out_valid   (coef_valid),
      .out_centroid(coef_centroid),
      .out_coef    (coef)
  );

  // --------------------------------------------------------------------------
  // Centroid and offset estimate
  // --------------------------------------------------------------------------
  bmj_est_centroid #(
      .ENGINE_LANES(ENGINE_LANES)
  ) u_centroid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fft_live),
      .in_first (fft_tag.trial_first),
      .in_last  (fft_tag.trial_last),
      .in_data  (fft_out_data),
      .in_coef  (coef),
      .out_valid(centroid_valid),
      .out_khat (centroid_khat)
  );

  // --------------------------------------------------------------------------
  // Trial multiply
  // --------------------------------------------------------------------------
  localparam int PRODUCT_W = 2 * SAMPLE_W;

  logic [TRIAL_LATENCY-1:1] trial_issue_q;
  logic trial_issue_s8;
  row_tag_t trial_tag_s8;
  // The valid of the last stage comes from trial_issue_s8
  /* verilator lint_off UNUSEDSIGNAL */
  row_tag_t [TRIAL_LATENCY:1] trial_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ENGINE_LANES-1:0][PRODUCT_W-1:0] product_rr_s7;
  logic [ENGINE_LANES-1:0][PRODUCT_W-1:0] product_ii_s7;
  logic [ENGINE_LANES-1:0][PRODUCT_W-1:0] product_ri_s7;
  logic [ENGINE_LANES-1:0][PRODUCT_W-1:0] product_ir_s7;
  cpx_t [ENGINE_LANES-1:0] ifft_in_s8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trial_issue_q <= '0;
    end else begin
      trial_issue_q <= {trial_issue_q[TRIAL_LATENCY-2:1], trial_issue};
    end
  end

  // The last valid has no reset, as on the snapshot line
  always_ff @(posedge clk) begin
    trial_issue_s8 <= trial_issue_q[TRIAL_LATENCY-1];
    trial_tag_q    <= {trial_tag_q[TRIAL_LATENCY-1:1], issue_tag};
  end

  always_comb begin
    trial_tag_s8       = trial_tag_q[TRIAL_LATENCY];
    trial_tag_s8.valid = trial_issue_s8;
  end

  localparam logic signed [PRODUCT_W:0] PRODUCT_HIGH = (PRODUCT_W + 1)'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [PRODUCT_W:0] PRODUCT_LOW = -(PRODUCT_W + 1)'(1 << (SAMPLE_W - 1));
  localparam logic signed [PRODUCT_W:0] PRODUCT_HALF = (PRODUCT_W + 1)'(1 << (COEF_FRAC - 1));

  // Q1.14 product back to the sample scale, rounded half up and saturated
  function automatic logic signed [SAMPLE_W-1:0] round_product(logic signed [PRODUCT_W:0] value);
    logic signed [PRODUCT_W:0] rounded;
    rounded = (value + PRODUCT_HALF) >>> COEF_FRAC;
    if (rounded > PRODUCT_HIGH) begin
      return PRODUCT_HIGH[SAMPLE_W-1:0];
    end else if (rounded < PRODUCT_LOW) begin
      return PRODUCT_LOW[SAMPLE_W-1:0];
    end
    return rounded[SAMPLE_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    for (int l = 0; l < ENGINE_LANES; l++) begin
      product_rr_s7[l] <= spectrum_word_s6[l].re * coef[l].re;
      product_ii_s7[l] <= spectrum_word_s6[l].im * coef[l].im;
      product_ri_s7[l] <= spectrum_word_s6[l].re * coef[l].im;
      product_ir_s7[l] <= spectrum_word_s6[l].im * coef[l].re;
    end
    for (int l = 0; l < ENGINE_LANES; l++) begin
      ifft_in_s8[l].re <= round_product(
          (PRODUCT_W + 1)'($signed(product_rr_s7[l])) - (PRODUCT_W + 1)'($signed(product_ii_s7[l]))
      );
      ifft_in_s8[l].im <= round_product(
          (PRODUCT_W + 1)'($signed(product_ri_s7[l])) + (PRODUCT_W + 1)'($signed(product_ir_s7[l]))
      );
    end
  end

  // --------------------------------------------------------------------------
  // Inverse transform
  // --------------------------------------------------------------------------
  // Block marks come from the row tag
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        ifft_out_valid;
  logic                        ifft_out_first;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        ifft_out_ovf;
  cpx_t     [ENGINE_LANES-1:0] ifft_out_data;
  row_tag_t                    ifft_tag;
  row_tag_t                    cost_tag;

  bmj_fft #(
      .POINTS (FFT_POINTS),
      .LANES  (ENGINE_LANES),
      .INVERSE(1'b1)
  ) u_ifft (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (trial_tag_s8.valid),
      .in_first (trial_tag_s8.valid && (trial_tag_s8.clock == '0)),
      .in_shift (IFFT_SHIFT),
      .in_data  (ifft_in_s8),
      .out_valid(ifft_out_valid),
      .out_first(ifft_out_first),
      .out_ovf  (ifft_out_ovf),
      .out_data (ifft_out_data)
  );

  bmj_delay #(
      .WIDTH ($bits(row_tag_t)),
      .STAGES(IFFT_LATENCY)
  ) u_ifft_tag (
      .clk     (clk),
      .in_data (trial_tag_s8),
      .out_data(ifft_tag)
  );

  always_comb begin
    cost_tag = ifft_tag;
    cost_tag.valid = ifft_tag.valid && (ifft_tag.channel == in_channel) &&
        ((state_q == COARSE) || (state_q == COARSE_WAIT) || (state_q == FINE) ||
         (state_q == FINE_WAIT));
  end

  // --------------------------------------------------------------------------
  // Saturated blocks of the sweep
  // --------------------------------------------------------------------------
  // A transform flags a saturated block on its last word, where the tag
  // still tells a live block from one of an aborted sweep.
  logic fft_ovf_live;
  logic ifft_ovf_live;

  // The saturation flags are low in reset, so the inverse count can read the
  // copy of the state, and the state's clear arc does not reach the count
  assign fft_ovf_live = fft_out_ovf && fft_live;
  assign ifft_ovf_live = ifft_out_ovf && ifft_tag.valid && (ifft_tag.channel == in_channel) &&
      ((state_copy_q == COARSE) || (state_copy_q == COARSE_WAIT) || (state_copy_q == FINE) ||
       (state_copy_q == FINE_WAIT));

  // The counts have no reset, because the start clears them and only a live
  // pass counts
  always_ff @(posedge clk) begin
    if (in_start || fft_ovf_live) begin
      fft_ovf_count_q <= in_start ? '0 : fft_ovf_count_q + 1'b1;
    end
    if (in_start || ifft_ovf_live) begin
      ifft_ovf_count_q <= in_start ? '0 : ifft_ovf_count_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Cost and minimum
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     trial_valid;
  logic signed [DISP_W-1:0] trial_disp;
  logic        [COST_W-1:0] trial_cost;
  /* verilator lint_on UNUSEDSIGNAL */

  bmj_est_cost #(
      .POINTS      (FFT_POINTS),
      .ENGINE_LANES(ENGINE_LANES)
  ) u_cost (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_clear          (in_start),
      .in_tag            (cost_tag),
      .in_data           (ifft_out_data),
      .out_trial_valid   (trial_valid),
      .out_trial_disp    (trial_disp),
      .out_trial_cost    (trial_cost),
      .out_pass_done     (pass_done),
      .out_pass_done_copy(pass_done_copy),
      .out_pass_fine     (pass_fine),
      .out_min_disp      (min_disp),
      .out_min_cost      (min_cost)
  );

endmodule
