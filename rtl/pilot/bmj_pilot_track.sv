// ============================================================================
// bmj_pilot_track.sv
// Pilot products, window phases and pilot tests
// ============================================================================

module bmj_pilot_track
  import bmj_pkg::*;
  import bmj_pilot_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  cpx_t        [         SYMS-1:0] in_sym,
    input  logic                            in_valid,
    input  logic                            in_track,
    input  logic        [  PILOT_IDX_W-1:0] in_index,
    input  logic        [              1:0] in_spacing,
    input  logic        [              2:0] in_half_window,
    input  logic        [  PILOT_IDX_W-1:0] in_position,
    input  logic        [  PILOT_SEQ_W-1:0] in_sequence,
    output theta_t      [  WORD_THETAS-1:0] out_theta_s11,
    output logic signed [      PHASE_W-1:0] out_delta_s12 [WORD_DELTAS],
    output logic        [WORD_ERRORS_W-1:0] out_errors_s15
);

  localparam int SUM_W = WINDOW_W;
  localparam int COUNT_W = WINDOW_COUNT_W;
  localparam int LANE_SLOTS = 8;  // values of the 3-bit lane count

  typedef struct packed {
    logic signed [PILOT_PRODUCT_W-1:0] re;
    logic signed [PILOT_PRODUCT_W-1:0] im;
  } product_t;

  typedef struct packed {
    logic signed [SUM_W-1:0] re;
    logic signed [SUM_W-1:0] im;
  } sum_t;

  typedef struct packed {
    sum_t               total;
    logic [COUNT_W-1:0] count;
  } sum_entry_t;

  typedef struct packed {
    product_t z;
    logic     valid;
    logic     tracked;
  } pilot_entry_t;

  typedef struct packed {
    theta_t theta;
    logic   valid;
    logic   tracked;
    logic   quadrant_fail;
  } center_entry_t;

  // --------------------------------------------------------------------------
  // Grid of the candidate
  // --------------------------------------------------------------------------
  logic [2:0] lanes;
  logic [2:0] half_window;
  logic       wide_window;

  assign lanes       = 3'(PILOT_LANES >> in_spacing);
  assign half_window = in_half_window;
  assign wide_window = (half_window != 3'd0);

  // --------------------------------------------------------------------------
  // Stage 1: pilots of the word, their points and marks
  // --------------------------------------------------------------------------
  cpx_t [PILOT_LANES-1:0]      pilot_s1;
  logic [PILOT_LANES-1:0][1:0] point_s1;
  logic [PILOT_LANES-1:0]      valid_s1;
  logic [PILOT_LANES-1:0]      product_valid_s1;
  logic [PILOT_LANES-1:0]      tracked_s1;

  always_ff @(posedge clk) begin
    for (int j = 0; j < PILOT_LANES; j++) begin
      logic [PILOT_IDX_W-1:0] symbol;
      logic [PILOT_IDX_W-1:0] slot;
      symbol = in_position + PILOT_IDX_W'(j << (4 + in_spacing));
      slot   = in_index + PILOT_IDX_W'(j);
      pilot_s1[j] <= in_sym[symbol];
      point_s1[j] <= in_sequence[2*slot+:2];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1   <= '0;
      tracked_s1 <= '0;
    end else begin
      for (int j = 0; j < PILOT_LANES; j++) begin
        tracked_s1[j] <= in_track && (j < lanes);
        valid_s1[j]   <= in_track && (j < lanes) && in_valid;
      end
    end
  end

  // The products are masked by a copy of the valid marks without reset,
  // because a reset edge on the marks would start the pair adders late in
  // the clock. A product that the copy lets through in a reset reaches only
  // the cleared sum line and pilot line entries that are marked invalid.
  always_ff @(posedge clk) begin
    for (int j = 0; j < PILOT_LANES; j++) begin
      product_valid_s1[j] <= in_track && (j < lanes) && in_valid;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: pilot products and pair sums
  // --------------------------------------------------------------------------
  product_t [PILOT_LANES-1:0] z_s2;
  sum_t     [            1:0] pair_s2;
  logic     [PILOT_LANES-1:0] valid_s2;
  logic     [PILOT_LANES-1:0] tracked_s2;
  logic     [            1:0] pair_count_s2[2];
  product_t [PILOT_LANES-1:0] z_s1;

  // z = r * conj(p) with p = a + j b of plus or minus one
  always_comb begin
    for (int j = 0; j < PILOT_LANES; j++) begin
      logic signed [PILOT_PRODUCT_W-1:0] rr;
      logic signed [PILOT_PRODUCT_W-1:0] ri;
      rr = PILOT_PRODUCT_W'(pilot_s1[j].re);
      ri = PILOT_PRODUCT_W'(pilot_s1[j].im);
      z_s1[j].re = (point_s1[j][0] ? -rr : rr) + (point_s1[j][1] ? -ri : ri);
      z_s1[j].im = (point_s1[j][0] ? -ri : ri) - (point_s1[j][1] ? -rr : rr);
      if (!product_valid_s1[j]) begin
        z_s1[j] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    z_s2 <= z_s1;
    for (int h = 0; h < 2; h++) begin
      pair_s2[h].re <= SUM_W'(z_s1[2*h].re) + SUM_W'(z_s1[2*h+1].re);
      pair_s2[h].im <= SUM_W'(z_s1[2*h].im) + SUM_W'(z_s1[2*h+1].im);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2      <= '0;
      tracked_s2    <= '0;
      pair_count_s2 <= '{default: '0};
    end else begin
      valid_s2   <= valid_s1;
      tracked_s2 <= tracked_s1;
      for (int h = 0; h < 2; h++) begin
        pair_count_s2[h] <= 2'(valid_s1[2*h]) + 2'(valid_s1[2*h+1]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: running sums and the pilot lines
  // --------------------------------------------------------------------------
  // The running sum is the only loop of the tracking path. It wraps modulo
  // 2**22, and the difference of two entries is the exact window sum.
  sum_entry_t   sum_line_s3  [  SUM_LINE_LEN];
  pilot_entry_t pilot_line_s3[PILOT_LINE_LEN];
  sum_entry_t   sum_new      [   PILOT_LANES];
  pilot_entry_t pilot_new    [   PILOT_LANES];

  always_comb begin
    sum_t               prefix [PILOT_LANES];
    logic [COUNT_W-1:0] counted[PILOT_LANES];
    prefix[0].re = SUM_W'(z_s2[0].re);
    prefix[0].im = SUM_W'(z_s2[0].im);
    prefix[1]    = pair_s2[0];
    prefix[2].re = pair_s2[0].re + SUM_W'(z_s2[2].re);
    prefix[2].im = pair_s2[0].im + SUM_W'(z_s2[2].im);
    prefix[3].re = pair_s2[0].re + pair_s2[1].re;
    prefix[3].im = pair_s2[0].im + pair_s2[1].im;
    counted[0]   = COUNT_W'(valid_s2[0]);
    counted[1]   = COUNT_W'(pair_count_s2[0]);
    counted[2]   = COUNT_W'(pair_count_s2[0]) + COUNT_W'(valid_s2[2]);
    counted[3]   = COUNT_W'(pair_count_s2[0]) + COUNT_W'(pair_count_s2[1]);
    for (int j = 0; j < PILOT_LANES; j++) begin
      sum_new[j].total.re  = sum_line_s3[0].total.re + prefix[j].re;
      sum_new[j].total.im  = sum_line_s3[0].total.im + prefix[j].im;
      sum_new[j].count     = sum_line_s3[0].count + counted[j];
      pilot_new[j].z       = z_s2[j];
      pilot_new[j].valid   = valid_s2[j];
      pilot_new[j].tracked = tracked_s2[j];
    end
  end

  // New entries, newest first, stacked on the lines. The stack starts with
  // LANE_SLOTS entries, so the read at d + LANE_SLOTS - lanes stays inside it
  // for every value of the 3-bit lane count.
  sum_entry_t   sum_stack  [  SUM_LINE_LEN + LANE_SLOTS];
  pilot_entry_t pilot_stack[PILOT_LINE_LEN + LANE_SLOTS];

  always_comb begin
    for (int k = 0; k < LANE_SLOTS; k++) begin
      if (LANE_SLOTS - 1 - k < PILOT_LANES) begin
        sum_stack[k]   = sum_new[(LANE_SLOTS-1-k)%PILOT_LANES];
        pilot_stack[k] = pilot_new[(LANE_SLOTS-1-k)%PILOT_LANES];
      end else begin
        sum_stack[k]   = '0;
        pilot_stack[k] = '0;
      end
    end
    for (int d = 0; d < SUM_LINE_LEN; d++) begin
      sum_stack[LANE_SLOTS+d] = sum_line_s3[d];
    end
    for (int d = 0; d < PILOT_LINE_LEN; d++) begin
      pilot_stack[LANE_SLOTS+d] = pilot_line_s3[d];
    end
  end

  // Newest pilot at index 0, so pilot g - d sits at index d
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_line_s3 <= '{default: '0};
    end else begin
      for (int d = 0; d < PILOT_LINE_LEN; d++) begin
        pilot_line_s3[d] <= pilot_stack[d+LANE_SLOTS-int'(lanes)];
      end
    end
  end

  // The sum and center lines have no asynchronous reset, because a reset
  // edge on them would start the window and center paths late in the clock.
  // The clear marks zero both lines in every clock of a reset and in the two
  // clocks after it. The products of the first word after a reset reach the
  // sum line in the third clock, and the center line later still, so both
  // lines hold what a reset of their own would have left.
  logic [1:0] line_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_clear_q <= '1;
    end else begin
      line_clear_q <= {line_clear_q[0], 1'b0};
    end
  end

  always_ff @(posedge clk) begin
    for (int d = 0; d < SUM_LINE_LEN; d++) begin
      if (line_clear_q[1]) begin
        sum_line_s3[d] <= '0;
      end else begin
        sum_line_s3[d] <= sum_stack[d+LANE_SLOTS-int'(lanes)];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4: window sums and counts, CORDIC half-turn stage
  // --------------------------------------------------------------------------
  // Center i is pilot g - M - i for the newest pilot g, so its window ends at
  // line index i and starts after index i + 2M + 1.
  sum_t                   window_s3  [PILOT_LANES];
  logic                   occupied_s3[PILOT_LANES];
  sum_t                   window_s4  [PILOT_LANES];
  product_t               z_s4       [PILOT_LANES];
  logic     [COUNT_W-1:0] count_s4   [PILOT_LANES];
  logic                   valid_s4   [PILOT_LANES];
  logic                   tracked_s4 [PILOT_LANES];

  always_comb begin
    for (int i = 0; i < PILOT_LANES; i++) begin
      sum_entry_t newest;
      sum_entry_t oldest;
      newest          = sum_line_s3[i];
      oldest          = sum_line_s3[i+2*int'(half_window)+1];
      window_s3[i].re = newest.total.re - oldest.total.re;
      window_s3[i].im = newest.total.im - oldest.total.im;
      occupied_s3[i]  = (newest.count != oldest.count);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < PILOT_LANES; i++) begin
      window_s4[i] <= window_s3[i];
      z_s4[i]      <= pilot_line_s3[i+int'(half_window)].z;
      count_s4[i]  <= sum_line_s3[i].count - sum_line_s3[i+2*int'(half_window)+1].count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4   <= '{default: 1'b0};
      tracked_s4 <= '{default: 1'b0};
    end else begin
      for (int i = 0; i < PILOT_LANES; i++) begin
        valid_s4[i]   <= pilot_line_s3[i+int'(half_window)].valid;
        tracked_s4[i] <= pilot_line_s3[i+int'(half_window)].tracked;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stages 4 to 10: window phases
  // --------------------------------------------------------------------------
  localparam int CORDIC_ITERATIONS = 11;

  theta_t cordic_theta_s10   [PILOT_LANES];
  logic   cordic_occupied_s10[PILOT_LANES];

  for (genvar i = 0; i < PILOT_LANES; i++) begin : g_cordic
    bmj_pilot_cordic #(
        .IN_W      (SUM_W),
        .ANGLE_W   (PHASE_W),
        .ITERATIONS(CORDIC_ITERATIONS),
        .LATENCY   (CORDIC_LATENCY)
    ) u_cordic (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (occupied_s3[i]),
        .in_re    (window_s3[i].re),
        .in_im    (window_s3[i].im),
        .out_valid(cordic_occupied_s10[i]),
        .out_angle(cordic_theta_s10[i])
    );
  end

  // --------------------------------------------------------------------------
  // Stages 5 to 8: quadrant test, M of 1 or more
  // --------------------------------------------------------------------------
  // Each product is formed from the two halves of the error, and the halves
  // are added into vr and vi a stage later, to keep the 40-bit carry out of
  // the multiply stage.
  localparam int ERROR_LOW_W = SUM_W / 2;
  localparam int HIGH_PRODUCT_W = PILOT_PRODUCT_W + SUM_W - ERROR_LOW_W;
  localparam int LOW_PRODUCT_W = PILOT_PRODUCT_W + ERROR_LOW_W + 1;

  typedef struct packed {
    logic signed [HIGH_PRODUCT_W-1:0] high;
    logic signed [LOW_PRODUCT_W-1:0]  low;
  } split_product_t;

  function automatic split_product_t split_product(logic signed [PILOT_PRODUCT_W-1:0] factor,
                                                   logic signed [SUM_W-1:0] error);
    split_product_t product;
    product.high = factor * $signed(error[SUM_W-1:ERROR_LOW_W]);
    product.low  = factor * $signed({1'b0, error[ERROR_LOW_W-1:0]});
    return product;
  endfunction

  function automatic logic signed [QUAD_SUM_W-1:0] whole_product(split_product_t product);
    return (QUAD_SUM_W'(product.high) <<< ERROR_LOW_W) + QUAD_SUM_W'(product.low);
  endfunction

  sum_t                            error_s5    [PILOT_LANES];
  product_t                        z_s5        [PILOT_LANES];
  logic                            takes_s5    [PILOT_LANES];
  split_product_t                  part_rr_s6  [PILOT_LANES];
  split_product_t                  part_ii_s6  [PILOT_LANES];
  split_product_t                  part_ir_s6  [PILOT_LANES];
  split_product_t                  part_ri_s6  [PILOT_LANES];
  logic                            takes_s6    [PILOT_LANES];
  logic signed    [QUAD_SUM_W-1:0] vr_s7       [PILOT_LANES];
  logic signed    [QUAD_SUM_W-1:0] vi_s7       [PILOT_LANES];
  logic                            takes_s7    [PILOT_LANES];
  logic                            quad_fail_s8[PILOT_LANES];

  always_ff @(posedge clk) begin
    for (int i = 0; i < PILOT_LANES; i++) begin
      error_s5[i].re <= window_s4[i].re - SUM_W'(z_s4[i].re);
      error_s5[i].im <= window_s4[i].im - SUM_W'(z_s4[i].im);
      z_s5[i]        <= z_s4[i];
      part_rr_s6[i]  <= split_product(z_s5[i].re, error_s5[i].re);
      part_ii_s6[i]  <= split_product(z_s5[i].im, error_s5[i].im);
      part_ir_s6[i]  <= split_product(z_s5[i].im, error_s5[i].re);
      part_ri_s6[i]  <= split_product(z_s5[i].re, error_s5[i].im);
      vr_s7[i]       <= whole_product(part_rr_s6[i]) + whole_product(part_ii_s6[i]);
      vi_s7[i]       <= whole_product(part_ir_s6[i]) - whole_product(part_ri_s6[i]);
    end
  end

  // vr <= |vi| puts the pilot outside its quadrant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      takes_s5     <= '{default: 1'b0};
      takes_s6     <= '{default: 1'b0};
      takes_s7     <= '{default: 1'b0};
      quad_fail_s8 <= '{default: 1'b0};
    end else begin
      for (int i = 0; i < PILOT_LANES; i++) begin
        logic signed [QUAD_SUM_W:0] below;
        logic signed [QUAD_SUM_W:0] above;
        takes_s5[i] <= wide_window && valid_s4[i] && (count_s4[i] >= COUNT_W'(2));
        takes_s6[i] <= takes_s5[i];
        takes_s7[i] <= takes_s6[i];
        below = (QUAD_SUM_W + 1)'(vr_s7[i]) - (QUAD_SUM_W + 1)'(vi_s7[i]);
        above = (QUAD_SUM_W + 1)'(vr_s7[i]) + (QUAD_SUM_W + 1)'(vi_s7[i]);
        quad_fail_s8[i] <= takes_s7[i] && ((below <= 0) || (above <= 0));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Marks beside the CORDIC
  // --------------------------------------------------------------------------
  logic [PILOT_LANES-1:0] valid_s10;
  logic [PILOT_LANES-1:0] tracked_s10;
  logic [PILOT_LANES-1:0] quad_fail_s10;
  logic [PILOT_LANES-1:0] valid_s4_bits;
  logic [PILOT_LANES-1:0] tracked_s4_bits;
  logic [PILOT_LANES-1:0] quad_fail_s8_bits;

  always_comb begin
    for (int i = 0; i < PILOT_LANES; i++) begin
      valid_s4_bits[i]     = valid_s4[i];
      tracked_s4_bits[i]   = tracked_s4[i];
      quad_fail_s8_bits[i] = quad_fail_s8[i];
    end
  end

  bmj_delay_ctl #(
      .WIDTH (2 * PILOT_LANES),
      .STAGES(CORDIC_LATENCY - 1)
  ) u_marks_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({valid_s4_bits, tracked_s4_bits}),
      .out_data({valid_s10, tracked_s10})
  );

  bmj_delay_ctl #(
      .WIDTH (PILOT_LANES),
      .STAGES(2)
  ) u_quad_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (quad_fail_s8_bits),
      .out_data(quad_fail_s10)
  );

  // --------------------------------------------------------------------------
  // Stage 11: empty windows held, center line and the word's pilots
  // --------------------------------------------------------------------------
  // An empty window takes the phase of the previous tracked pilot, and the
  // first tracked pilot of a candidate takes zero.
  center_entry_t center_line_s11[             CENTER_LINE_LEN];
  center_entry_t center_new     [                 PILOT_LANES];
  center_entry_t center_stack   [CENTER_LINE_LEN + LANE_SLOTS];
  center_entry_t center_next    [             CENTER_LINE_LEN];

  always_comb begin
    theta_t previous_theta;
    logic   previous_tracked;
    previous_theta   = center_line_s11[0].theta;
    previous_tracked = center_line_s11[0].tracked;
    for (int i = PILOT_LANES - 1; i >= 0; i--) begin
      center_new[i].valid         = valid_s10[i];
      center_new[i].tracked       = tracked_s10[i];
      center_new[i].quadrant_fail = quad_fail_s10[i];
      if (cordic_occupied_s10[i]) begin
        center_new[i].theta = cordic_theta_s10[i];
      end else if (previous_tracked) begin
        center_new[i].theta = previous_theta;
      end else begin
        center_new[i].theta = '0;
      end
      if (i < lanes) begin
        previous_theta   = center_new[i].theta;
        previous_tracked = center_new[i].tracked;
      end
    end
    for (int k = 0; k < LANE_SLOTS; k++) begin
      center_stack[k] = '0;
    end
    for (int d = 0; d < CENTER_LINE_LEN; d++) begin
      center_stack[LANE_SLOTS+d] = center_line_s11[d];
    end
    for (int d = 0; d < CENTER_LINE_LEN; d++) begin
      if (d < lanes) begin
        center_next[d] = (d < PILOT_LANES) ? center_new[d%PILOT_LANES] : '0;
      end else begin
        center_next[d] = center_stack[d+LANE_SLOTS-int'(lanes)];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (line_clear_q[1]) begin
      center_line_s11 <= '{default: '0};
    end else begin
      center_line_s11 <= center_next;
    end
  end

  // Pilot l of the word two before the newest is pilot w * lanes - 1 + l
  theta_t        [WORD_THETAS-1:0] theta_s11;
  logic          [WORD_THETAS-1:0] valid_s11;
  logic          [WORD_THETAS-1:0] quad_fail_s11;
  center_entry_t                   word_pilot      [WORD_THETAS];
  logic          [WORD_THETAS-1:0] word_pilot_used;

  always_comb begin
    for (int l = 0; l < WORD_THETAS; l++) begin
      int index;
      index              = 3 * int'(lanes) - int'(half_window) - l;
      word_pilot[l]      = '0;
      word_pilot_used[l] = 1'b0;
      for (int d = 0; d < CENTER_LINE_LEN; d++) begin
        if (index == d) begin
          word_pilot[l]      = center_next[d];
          word_pilot_used[l] = (l <= int'(lanes) + 1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < WORD_THETAS; l++) begin
      theta_s11[l] <= word_pilot[l].theta;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s11     <= '0;
      quad_fail_s11 <= '0;
    end else begin
      for (int l = 0; l < WORD_THETAS; l++) begin
        valid_s11[l]     <= word_pilot_used[l] && word_pilot[l].valid;
        quad_fail_s11[l] <= word_pilot_used[l] && word_pilot[l].quadrant_fail;
      end
    end
  end

  assign out_theta_s11 = theta_s11;

  // --------------------------------------------------------------------------
  // Stage 12: steps between pilots
  // --------------------------------------------------------------------------
  logic signed [    PHASE_W-1:0] delta_s12     [WORD_DELTAS];
  logic signed [    PHASE_W-1:0] span_s12      [PILOT_LANES];
  logic        [WORD_THETAS-1:0] valid_s12;
  logic        [WORD_THETAS-1:0] quad_fail_s12;

  always_ff @(posedge clk) begin
    for (int l = 0; l < WORD_DELTAS; l++) begin
      delta_s12[l] <= $signed(theta_s11[l+1] - theta_s11[l]);
    end
    for (int j = 0; j < PILOT_LANES; j++) begin
      span_s12[j] <= $signed(theta_s11[j+2] - theta_s11[j]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s12     <= '0;
      quad_fail_s12 <= '0;
    end else begin
      valid_s12     <= valid_s11;
      quad_fail_s12 <= quad_fail_s11;
    end
  end

  assign out_delta_s12 = delta_s12;

  // --------------------------------------------------------------------------
  // Stage 13: step test and the distance from the neighbours' mean
  // --------------------------------------------------------------------------
  // Pilot j of the word is entry j + 1, between entries j and j + 2
  logic signed [PHASE_W-1:0] distance_s13 [PILOT_LANES];
  logic [PILOT_LANES-1:0]    step_fail_s13;
  logic [PILOT_LANES-1:0]    mean_takes_s13;
  logic [PILOT_LANES-1:0]    quad_fail_s13;

  always_ff @(posedge clk) begin
    for (int j = 0; j < PILOT_LANES; j++) begin
      distance_s13[j] <= delta_s12[j] - (span_s12[j] >>> 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_fail_s13  <= '0;
      mean_takes_s13 <= '0;
      quad_fail_s13  <= '0;
    end else begin
      for (int j = 0; j < PILOT_LANES; j++) begin
        step_fail_s13[j] <= valid_s12[j] && valid_s12[j+1] && ((delta_s12[j] > $signed(
            STEP_LIMIT
        )) || (delta_s12[j] < -$signed(
            STEP_LIMIT
        )));
        mean_takes_s13[j] <= !wide_window && valid_s12[j] && valid_s12[j+1] && valid_s12[j+2];
        quad_fail_s13[j] <= quad_fail_s12[j+1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stages 14 and 15: pilot errors of the word
  // --------------------------------------------------------------------------
  logic [PILOT_LANES-1:0] error_s14;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_s14      <= '0;
      out_errors_s15 <= '0;
    end else begin
      for (int j = 0; j < PILOT_LANES; j++) begin
        logic mean_fail;
        mean_fail = mean_takes_s13[j] && ((distance_s13[j] >= $signed(QUADRANT_LIMIT)) ||
                                          (distance_s13[j] <= -$signed(QUADRANT_LIMIT)));
        error_s14[j] <= (j < lanes) && (mean_fail || step_fail_s13[j] || quad_fail_s13[j]);
      end
      out_errors_s15 <= WORD_ERRORS_W'(error_s14[0]) + WORD_ERRORS_W'(error_s14[1])
          + WORD_ERRORS_W'(error_s14[2]) + WORD_ERRORS_W'(error_s14[3]);
    end
  end

endmodule
