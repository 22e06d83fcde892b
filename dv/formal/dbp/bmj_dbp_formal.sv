// ============================================================================
// bmj_dbp_formal.sv
// Exact delay of the disabled backpropagation unit
// ============================================================================

module bmj_dbp_formal #(
    parameter int SAMPLES = 8
) (
    input logic                            clk,
    input logic                            rst_n,
    input bmj_pkg::cpx_t     [SAMPLES-1:0] in_x,
    input bmj_pkg::cpx_t     [SAMPLES-1:0] in_y,
    input bmj_pkg::side_t                  in_side,
    input bmj_pkg::dbp_cfg_t               in_cfg
);

  import bmj_pkg::*;

  localparam int STAGE_EN = 9;
  localparam int STAGE_ANGLE = 10;
  localparam int STAGE_TABLE = 11;
  localparam int STAGE_EVENT = 9;
  localparam int AGE_W = 5;

  // --------------------------------------------------------------------------
  // Design under proof
  // --------------------------------------------------------------------------
  cpx_t  [SAMPLES-1:0] out_x;
  cpx_t  [SAMPLES-1:0] out_y;
  side_t               out_side;
  logic                out_sat;

  bmj_dbp #(
      .SAMPLES(SAMPLES)
  ) u_dbp (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_x    (in_x),
      .in_y    (in_y),
      .in_side (in_side),
      .in_cfg  (in_cfg),
      .out_x   (out_x),
      .out_y   (out_y),
      .out_side(out_side),
      .out_sat (out_sat)
  );

  // --------------------------------------------------------------------------
  // Start in reset
  // --------------------------------------------------------------------------
  logic initial_q = 1'b1;

  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  always_comb begin
    if (initial_q) assume (!rst_n);
  end

  // --------------------------------------------------------------------------
  // Reference delay line
  // --------------------------------------------------------------------------
  // Stage s of a line holds the word that entered s + 1 clocks ago. The
  // clock count restarts with every reset, so a word is compared only if it
  // entered after the last reset ended.
  logic  [  AGE_W-1:0]              age_q = '0;
  logic  [  AGE_W-1:0]              ref_count_q;
  logic  [LAT_DBP-1:0]              ref_en_q;
  side_t [LAT_DBP-1:0]              ref_side_q;
  cpx_t  [LAT_DBP-1:0][SAMPLES-1:0] ref_x_q;
  cpx_t  [LAT_DBP-1:0][SAMPLES-1:0] ref_y_q;
  logic                             ref_live;

  always_ff @(posedge clk) begin
    if (age_q != '1) age_q <= age_q + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count_q <= '0;
    end else if (ref_count_q < AGE_W'(LAT_DBP)) begin
      ref_count_q <= ref_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    ref_en_q   <= {ref_en_q[LAT_DBP-2:0], in_cfg.en};
    ref_side_q <= {ref_side_q[LAT_DBP-2:0], in_side};
    ref_x_q    <= {ref_x_q[LAT_DBP-2:0], in_x};
    ref_y_q    <= {ref_y_q[LAT_DBP-2:0], in_y};
  end

  assign ref_live = (ref_count_q == AGE_W'(LAT_DBP));

  // --------------------------------------------------------------------------
  // Enable each word carries in the unit
  // --------------------------------------------------------------------------
  // A reset clears the enable of every word up to the phase stage. Stages
  // past it are not reset, and start as enabled so that nothing is claimed
  // of the words in flight at the start.
  logic [        STAGE_EN:1] word_en_head_q;
  logic [LAT_DBP:STAGE_EN+1] word_en_tail_q = '1;
  logic [         LAT_DBP:1] word_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_en_head_q <= '0;
    end else begin
      word_en_head_q <= {word_en_head_q[STAGE_EN-1:1], in_cfg.en};
    end
  end

  always_ff @(posedge clk) begin
    word_en_tail_q <= {word_en_tail_q[LAT_DBP-1:STAGE_EN+1], word_en_head_q[STAGE_EN]};
  end

  assign word_en = {word_en_tail_q, word_en_head_q};

  // Ties the first clock to the age, so that induction starts from no
  // other first clock
  always_comb begin
    assert (initial_q == (age_q == '0));
    assert (age_q >= ref_count_q);
    assert (!initial_q || (word_en_tail_q == '1));
  end

  // --------------------------------------------------------------------------
  // Main properties
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!initial_q && rst_n && ref_live) begin
      // Sideband delayed by exactly LAT_DBP clocks
      assert (out_side == ref_side_q[LAT_DBP-1]);

      // A disabled word leaves exactly as it entered, with no event
      if (!ref_en_q[LAT_DBP-1]) begin
        assert (out_x == ref_x_q[LAT_DBP-1]);
        assert (out_y == ref_y_q[LAT_DBP-1]);
        assert (!out_sat);
      end

      // A disabled word between two enabled ones, and an event
      cover (!ref_en_q[LAT_DBP-1] && ref_en_q[LAT_DBP-2] && word_en[LAT_DBP-2]);
      cover (out_sat);
    end
  end

  // --------------------------------------------------------------------------
  // Helper invariants, one stage each, so that induction closes in a step
  // --------------------------------------------------------------------------
  function automatic logic [31:0] scaled(logic signed [SAMPLE_W-1:0] value);
    return {{2{value[SAMPLE_W-1]}}, value, 14'b0};
  endfunction

  function automatic logic [18:0] widened(logic signed [SAMPLE_W-1:0] value);
    return {{3{value[SAMPLE_W-1]}}, value};
  endfunction

  always_ff @(posedge clk) begin
    if (!initial_q) begin
      for (int s = 1; s <= LAT_DBP; s++) begin
        // The unit's enable and sideband follow the words since the reset
        if (s <= STAGE_EN) assert (u_dbp.en_q[s] == word_en[s]);
        if (s <= int'(ref_count_q)) begin
          assert (word_en[s] == ref_en_q[s-1]);
          assert (u_dbp.side_q[s] == ref_side_q[s-1]);
        end else begin
          if (s <= STAGE_EN) assert (!word_en[s]);
          assert (u_dbp.side_q[s] == SIDE_IDLE);
        end

        // No event for a disabled word
        if (s == STAGE_EVENT && !word_en[s]) assert (!u_dbp.event_sat_s9);
        if (s > STAGE_EVENT && !word_en[s]) begin
          assert (!u_dbp.u_event_delay.g_line.line_data_q[s-STAGE_EVENT-1]);
        end
      end

      // Samples beside the phase
      for (int s = 0; s < STAGE_TABLE; s++) begin
        if (int'(age_q) > s) begin
          assert (u_dbp.u_word_delay.g_line.line_data_q[s] == {ref_x_q[s], ref_y_q[s]});
        end
      end
    end
  end

  for (genvar n = 0; n < SAMPLES; n++) begin : g_sample
    always_ff @(posedge clk) begin
      if (!initial_q) begin
        if (!word_en[STAGE_ANGLE]) assert (u_dbp.phase_angle_s10[n] == '0);

        if (!word_en[STAGE_TABLE]) begin
          assert (u_dbp.g_rotate[n].u_rotate.cos_s11 == 16'sd16384);
          assert (u_dbp.g_rotate[n].u_rotate.sin_s11 == 16'sd0);
          assert (u_dbp.g_rotate[n].u_rotate.quadrant_s11 == 2'd0);
        end

        if (!word_en[STAGE_TABLE+1] && int'(age_q) > STAGE_TABLE) begin
          assert (u_dbp.g_rotate[n].u_rotate.quadrant_s12 == 2'd0);
          assert (u_dbp.g_rotate[n].u_rotate.re_cos_s12[0] == scaled(ref_x_q[STAGE_TABLE][n].re));
          assert (u_dbp.g_rotate[n].u_rotate.im_cos_s12[0] == scaled(ref_x_q[STAGE_TABLE][n].im));
          assert (u_dbp.g_rotate[n].u_rotate.re_cos_s12[1] == scaled(ref_y_q[STAGE_TABLE][n].re));
          assert (u_dbp.g_rotate[n].u_rotate.im_cos_s12[1] == scaled(ref_y_q[STAGE_TABLE][n].im));
          assert (u_dbp.g_rotate[n].u_rotate.re_sin_s12[0] == '0);
          assert (u_dbp.g_rotate[n].u_rotate.im_sin_s12[0] == '0);
          assert (u_dbp.g_rotate[n].u_rotate.re_sin_s12[1] == '0);
          assert (u_dbp.g_rotate[n].u_rotate.im_sin_s12[1] == '0);
        end

        if (!word_en[STAGE_TABLE+2] && int'(age_q) > STAGE_TABLE + 1) begin
          assert (u_dbp.g_rotate[n].u_rotate.re_shifted_s13[0] == widened(
              ref_x_q[STAGE_TABLE+1][n].re
          ));
          assert (u_dbp.g_rotate[n].u_rotate.im_shifted_s13[0] == widened(
              ref_x_q[STAGE_TABLE+1][n].im
          ));
          assert (u_dbp.g_rotate[n].u_rotate.re_shifted_s13[1] == widened(
              ref_y_q[STAGE_TABLE+1][n].re
          ));
          assert (u_dbp.g_rotate[n].u_rotate.im_shifted_s13[1] == widened(
              ref_y_q[STAGE_TABLE+1][n].im
          ));
        end

        if (!word_en[LAT_DBP] && int'(age_q) > LAT_DBP - 1) begin
          assert (out_x[n] == ref_x_q[LAT_DBP-1][n]);
          assert (out_y[n] == ref_y_q[LAT_DBP-1][n]);
        end
      end
    end
  end

endmodule
