// ============================================================================
// bmj_pilot_ctrl.sv
// Scan schedule, tracking and pilot states of one polarization
// ============================================================================

module bmj_pilot_ctrl
  import bmj_pkg::*;
  import bmj_pilot_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_restart_s1,
    input  pilot_cfg_t                        in_cfg_s1,
    input  logic          [  PILOT_IDX_W-1:0] in_word_s1,
    output logic                              out_scan,
    output logic                              out_dwell_first,
    output logic                              out_dwell_last,
    output logic                              out_scan_first,
    output logic                              out_scan_last,
    output logic          [  PILOT_IDX_W-1:0] out_scan_position,
    output logic          [              1:0] out_scan_spacing,
    output logic          [  PILOT_IDX_W-1:0] out_scan_slot,
    input  logic                              in_done,
    input  logic                              in_pass,
    input  logic                              in_sequence_id,
    input  logic          [  PILOT_IDX_W-1:0] in_shift,
    input  logic          [  PILOT_IDX_W-1:0] in_position,
    output logic                              out_track,
    output logic          [  PILOT_IDX_W-1:0] out_track_index,
    output logic          [              1:0] out_track_spacing,
    output logic          [              2:0] out_track_half_window,
    output logic          [  PILOT_IDX_W-1:0] out_track_position,
    output logic          [  PILOT_SEQ_W-1:0] out_track_sequence,
    input  logic                              in_restart_s15,
    input  logic                              in_en_s15,
    input  logic          [WORD_ERRORS_W-1:0] in_errors_s15,
    input  table_angle_t                      in_last_s16,
    output phase_source_e                     out_source_s16,
    output table_angle_t                      out_held_s16,
    output pilot_info_t                       out_info_s16
);

  localparam int EXPECT_LEN = SCAN_RESULT_STAGE - 1;
  localparam int AGE_MAX = (1 << START_WAIT_W) - 1;

  typedef enum logic {
    START_SCAN  = 1'b0,
    START_TRACK = 1'b1
  } start_kind_e;

  // --------------------------------------------------------------------------
  // Settings of the word at stage 1
  // --------------------------------------------------------------------------
  logic [            1:0] spacing_s1;
  logic [SCAN_SLOT_W-1:0] dwell_words_s1;
  logic [SCAN_SLOT_W-1:0] dwell_last_word_s1;
  logic [PILOT_IDX_W-1:0] last_position_s1;

  assign spacing_s1         = spacing_rule(in_cfg_s1.spacing);
  assign dwell_words_s1     = SCAN_SLOT_W'({6'd0, in_cfg_s1.dwell} + 9'd1) << (4 + spacing_s1);
  assign dwell_last_word_s1 = dwell_words_s1 - 1'b1;
  assign last_position_s1   = PILOT_IDX_W'((16 << spacing_s1) - 1);

  // ==========================================================================
  // Front end, one word per clock at stage 1
  // ==========================================================================
  logic                           start_pending_q;
  start_kind_e                    start_kind_q;
  logic        [START_WAIT_W-1:0] start_wait_q;
  logic                           scan_active_q;
  logic        [ SCAN_SLOT_W-1:0] dwell_word_q;
  logic        [ PILOT_IDX_W-1:0] dwell_index_q;
  logic        [ PILOT_IDX_W-1:0] dwell_index_next;
  logic        [ PILOT_IDX_W-1:0] scan_position_q;
  logic        [  EXPECT_LEN-1:0] expect_q;
  logic        [START_WAIT_W-1:0] restart_age_q;
  pilot_cand_t                    result_q;
  logic                           track_q;
  logic        [ PILOT_IDX_W-1:0] cand_position_q;
  logic        [ PILOT_IDX_W-1:0] cand_shift_q;
  logic        [             1:0] cand_spacing_q;
  logic        [             2:0] cand_half_window_q;
  logic        [ PILOT_SEQ_W-1:0] cand_sequence_q;
  logic                           fail_q;

  logic                           scan_now;
  logic                           dwell_last;
  logic                           scan_last;
  logic                           start_now;
  logic                           done_valid;
  logic                           fail_valid;
  logic                           track_start;
  logic                           cand_load;

  // Scan controls of the word at stage 1
  assign scan_now = scan_active_q && !in_restart_s1;
  assign dwell_last = (dwell_word_q == dwell_last_word_s1);
  assign scan_last = dwell_last && (dwell_index_q == last_position_s1);

  assign out_scan = scan_now;
  assign out_dwell_first = scan_now && (dwell_word_q == '0);
  assign out_dwell_last = scan_now && dwell_last;
  assign out_scan_first = scan_now && (dwell_index_q == '0);
  assign out_scan_last = scan_now && scan_last;
  assign out_scan_position = scan_position_q;
  assign out_scan_spacing = spacing_s1;
  assign out_scan_slot = PILOT_IDX_W'(in_word_s1 << (2 - spacing_s1));

  // Events, a restart first
  assign start_now = start_pending_q && (start_wait_q == START_WAIT_W'(1)) && !in_restart_s1;
  assign done_valid = in_done && expect_q[EXPECT_LEN-1];
  assign fail_valid = fail_q && !in_restart_s1 && (restart_age_q >= START_WAIT_W'(FAIL_AGE));
  assign track_start = start_now && (start_kind_q == START_TRACK);
  assign cand_load   = start_pending_q && (start_wait_q == START_WAIT_W'(2))
      && (start_kind_q == START_TRACK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_pending_q <= 1'b0;
      start_kind_q    <= START_SCAN;
      start_wait_q    <= '0;
      result_q        <= '0;
    end else begin
      if (in_restart_s1) begin
        start_pending_q <= in_cfg_s1.en;
        start_kind_q    <= START_SCAN;
        start_wait_q    <= START_WAIT_W'(RESTART_LOAD);
      end else if (start_now) begin
        start_pending_q <= 1'b0;
      end else if (fail_valid) begin
        start_pending_q <= 1'b1;
        start_kind_q    <= START_SCAN;
        start_wait_q    <= START_WAIT_W'(FAIL_LOAD);
      end else if (done_valid) begin
        start_pending_q <= 1'b1;
        start_kind_q <= in_pass ? START_TRACK : START_SCAN;
        start_wait_q <= START_WAIT_W'(DONE_LOAD);
        result_q <= '{sequence_id: in_sequence_id, position: in_position, shift: in_shift};
      end else if (start_pending_q) begin
        start_wait_q <= start_wait_q - 1'b1;
      end
    end
  end

  // Dwell counters of the word at stage 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active_q <= 1'b0;
      dwell_word_q  <= '0;
    end else begin
      if (in_restart_s1) begin
        scan_active_q <= 1'b0;
      end else if (start_now && (start_kind_q == START_SCAN)) begin
        scan_active_q <= 1'b1;
        dwell_word_q  <= '0;
      end else if (scan_active_q) begin
        if (scan_last) begin
          scan_active_q <= 1'b0;
        end else if (dwell_last) begin
          dwell_word_q <= '0;
        end else begin
          dwell_word_q <= dwell_word_q + 1'b1;
        end
      end
    end
  end

  // Dwell index, held through a restart
  always_comb begin
    dwell_index_next = dwell_index_q;
    if (start_now && (start_kind_q == START_SCAN)) begin
      dwell_index_next = '0;
    end else if (scan_now && dwell_last && !scan_last) begin
      dwell_index_next = dwell_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dwell_index_q <= '0;
    end else begin
      dwell_index_q <= dwell_index_next;
    end
  end

  // The scan selects its candidates by a copy of the dwell index without
  // reset, because a reset edge on the index would start the scan's product
  // path late in the clock. The copy loads zero in every clock of a reset.
  always_ff @(posedge clk) begin
    scan_position_q <= dwell_index_next;
  end

  // A result is taken only from a scan that no restart abandoned
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q      <= '0;
      restart_age_q <= START_WAIT_W'(AGE_MAX);
    end else begin
      if (in_restart_s1) begin
        expect_q      <= '0;
        restart_age_q <= START_WAIT_W'(1);
      end else begin
        expect_q <= {expect_q[EXPECT_LEN-2:0], scan_now && scan_last};
        if (restart_age_q != START_WAIT_W'(AGE_MAX)) begin
          restart_age_q <= restart_age_q + 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tracked candidate, for the word at the unit input
  // --------------------------------------------------------------------------
  // A restart stops the tracking two words later, because the two words
  // before the restart word are rotated with pilots of the words after it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q            <= 1'b0;
      cand_position_q    <= '0;
      cand_shift_q       <= '0;
      cand_spacing_q     <= '0;
      cand_half_window_q <= '0;
      cand_sequence_q    <= '0;
    end else begin
      track_q <= (track_q || track_start) && !in_restart_s1 && !fail_valid;
      if (cand_load) begin
        cand_position_q    <= result_q.position;
        cand_shift_q       <= result_q.shift;
        cand_spacing_q     <= spacing_s1;
        cand_half_window_q <= half_window_rule(in_cfg_s1.spacing, in_cfg_s1.half_window);
        cand_sequence_q    <= result_q.sequence_id ? in_cfg_s1.seq_y : in_cfg_s1.seq_x;
      end
    end
  end

  // The tracking path and the phase take the spacing, position and
  // half-window from copies without reset, because a reset edge on the
  // candidate would start their long paths late in the clock. Each copy
  // loads what the candidate loads, which is zero in every clock of a reset.
  logic [            1:0] track_spacing_q;
  logic [PILOT_IDX_W-1:0] track_position_q;
  logic [            2:0] track_half_window_q;

  always_ff @(posedge clk) begin
    if (cand_load) begin
      track_spacing_q     <= spacing_s1;
      track_position_q    <= result_q.position;
      track_half_window_q <= half_window_rule(in_cfg_s1.spacing, in_cfg_s1.half_window);
    end else begin
      track_spacing_q     <= cand_spacing_q;
      track_position_q    <= cand_position_q;
      track_half_window_q <= cand_half_window_q;
    end
  end

  assign out_track = track_q || track_start;
  assign out_track_index = PILOT_IDX_W'((in_word_s1 + 1'b1) << (2 - cand_spacing_q)) + cand_shift_q;
  assign out_track_spacing = track_spacing_q;
  assign out_track_half_window = track_half_window_q;
  assign out_track_position = track_position_q;
  assign out_track_sequence = cand_sequence_q;

  // ==========================================================================
  // Pilot states, word w while word w + 16 is at stage 1
  // ==========================================================================
  logic                               pending_q;
  logic          [  START_WAIT_W-1:0] pending_wait_q;
  logic                               pending_pass_q;
  pilot_cand_t                        pending_cand_q;
  logic          [               1:0] pending_spacing_q;
  logic          [               3:0] pending_threshold_q;
  pilot_state_e                       state_q;
  phase_source_e                      source_q;
  logic                               lost_q;
  table_angle_t                       held_q;
  pilot_cand_t                        state_cand_q;
  logic          [               1:0] state_spacing_q;
  logic          [               3:0] state_threshold_q;
  logic          [   PILOT_IDX_W-1:0] frame_word_q;
  logic          [FRAME_ERRORS_W-1:0] frame_errors_q;
  pilot_info_t                        info_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q           <= 1'b0;
      pending_wait_q      <= '0;
      pending_pass_q      <= 1'b0;
      pending_cand_q      <= '0;
      pending_spacing_q   <= '0;
      pending_threshold_q <= '0;
    end else begin
      if (in_restart_s15) begin
        pending_q <= 1'b0;
      end else if (done_valid) begin
        pending_q <= 1'b1;
        pending_wait_q <= START_WAIT_W'(PENDING_LOAD);
        pending_pass_q <= in_pass;
        pending_cand_q <= '{sequence_id: in_sequence_id, position: in_position, shift: in_shift};
        pending_spacing_q <= spacing_s1;
        pending_threshold_q <= in_cfg_s1.threshold;
      end else if (pending_q) begin
        if (pending_wait_q == '0) begin
          pending_q <= 1'b0;
        end else begin
          pending_wait_q <= pending_wait_q - 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Rules of the word
  // --------------------------------------------------------------------------
  pilot_state_e                    state;
  phase_source_e                   source;
  logic                            lost;
  logic                            loss;
  logic                            fail;
  logic                            tracking;
  logic                            judge;
  logic                            verify_start;
  logic                            frame_start;
  logic          [PILOT_IDX_W-1:0] frame_last_word;
  logic          [PILOT_IDX_W-1:0] word_state;
  logic          [            1:0] pending_spacing_copy_q;
  logic          [PILOT_IDX_W-1:0] pending_shift_copy_q;
  logic          [            1:0] state_spacing_copy_q;
  logic          [PILOT_IDX_W-1:0] state_shift_copy_q;
  logic          [PILOT_IDX_W-1:0] pending_index;
  logic          [PILOT_IDX_W-1:0] state_index;
  pilot_cand_t                     cand;
  logic          [            1:0] cand_spacing;
  logic          [            3:0] cand_threshold;

  assign word_state      = in_word_s1 - PILOT_IDX_W'(STATE_STAGE);
  assign tracking        = (state_q == PILOT_VERIFY) || (state_q == PILOT_LOCKED);
  assign frame_last_word = PILOT_IDX_W'((16 << state_spacing_q) - 1);
  assign judge           = tracking && (frame_word_q == frame_last_word);
  assign verify_start    = pending_q && (pending_wait_q == '0) && pending_pass_q;

  always_comb begin
    state          = state_q;
    lost           = lost_q;
    loss           = 1'b0;
    fail           = 1'b0;
    frame_start    = 1'b0;
    cand           = state_cand_q;
    cand_spacing   = state_spacing_q;
    cand_threshold = state_threshold_q;

    if (in_restart_s15) begin
      state = in_en_s15 ? PILOT_SEARCH : PILOT_OFF;
      lost  = 1'b0;
    end else if (pending_q && (pending_wait_q == '0)) begin
      if (verify_start) begin
        state          = PILOT_VERIFY;
        frame_start    = 1'b1;
        cand           = pending_cand_q;
        cand_spacing   = pending_spacing_q;
        cand_threshold = pending_threshold_q;
      end
    end else if (judge) begin
      if (frame_errors_q <= FRAME_ERRORS_W'(state_threshold_q)) begin
        state       = PILOT_LOCKED;
        frame_start = 1'b1;
      end else begin
        loss  = (state_q == PILOT_LOCKED);
        lost  = lost_q || loss;
        state = PILOT_SEARCH;
        fail  = 1'b1;
      end
    end

    if (state == PILOT_LOCKED) begin
      source = SOURCE_PILOT;
    end else if (lost) begin
      source = SOURCE_HELD;
    end else begin
      source = SOURCE_ZERO;
    end
  end

  // Description of the word
  pilot_info_t info;

  // Sequence indices of both candidates, formed ahead of the state decision
  // from copies of their spacing and shift. The copies have no reset, because
  // a reset edge would start the index path late in the clock. Each loads
  // what its original loads, which is zero in every clock of a reset.
  always_ff @(posedge clk) begin
    if (!in_restart_s15 && done_valid) begin
      pending_spacing_copy_q <= spacing_s1;
      pending_shift_copy_q   <= in_shift;
    end else begin
      pending_spacing_copy_q <= pending_spacing_q;
      pending_shift_copy_q   <= pending_cand_q.shift;
    end
    state_spacing_copy_q <= cand_spacing;
    state_shift_copy_q   <= cand.shift;
  end

  always_comb begin
    pending_index = PILOT_IDX_W'(word_state << (2 - pending_spacing_copy_q)) + pending_shift_copy_q;
    state_index = PILOT_IDX_W'(word_state << (2 - state_spacing_copy_q)) + state_shift_copy_q;
  end

  always_comb begin
    info        = '0;
    info.state  = state;
    info.change = (source != source_q);
    info.loss   = loss;
    if ((state == PILOT_VERIFY) || (state == PILOT_LOCKED)) begin
      info.sequence_id = cand.sequence_id;
      info.position    = cand.position;
      info.shift       = cand.shift;
      info.spacing     = cand_spacing;
      info.index       = verify_start ? pending_index : state_index;
    end
    if (state == PILOT_LOCKED) begin
      info.errors = in_errors_s15;
    end
  end

  // --------------------------------------------------------------------------
  // State, frame count, held angle and description
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q           <= PILOT_OFF;
      source_q          <= SOURCE_ZERO;
      lost_q            <= 1'b0;
      held_q            <= '0;
      state_cand_q      <= '0;
      state_spacing_q   <= '0;
      state_threshold_q <= '0;
      frame_word_q      <= '0;
      frame_errors_q    <= '0;
      fail_q            <= 1'b0;
      info_q            <= '0;
    end else begin
      state_q           <= state;
      source_q          <= source;
      lost_q            <= lost;
      state_cand_q      <= cand;
      state_spacing_q   <= cand_spacing;
      state_threshold_q <= cand_threshold;
      fail_q            <= fail;

      if (in_restart_s15) begin
        held_q <= '0;
      end else if (state_q == PILOT_LOCKED) begin
        held_q <= in_last_s16;
      end

      if (frame_start) begin
        frame_word_q   <= '0;
        frame_errors_q <= FRAME_ERRORS_W'(in_errors_s15);
      end else begin
        frame_word_q   <= frame_word_q + 1'b1;
        frame_errors_q <= frame_errors_q + FRAME_ERRORS_W'(in_errors_s15);
      end

      info_q <= info;
    end
  end

  assign out_source_s16 = source_q;
  assign out_held_s16   = held_q;
  assign out_info_s16   = info_q;

endmodule
