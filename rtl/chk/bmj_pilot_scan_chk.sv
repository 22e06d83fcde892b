// ============================================================================
// bmj_pilot_scan_chk.sv
// Assertions of the pilot scan
// ============================================================================

module bmj_pilot_scan_chk
  import bmj_pkg::*;
  import bmj_pilot_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_scan,
    input logic                   in_dwell_first,
    input logic                   in_dwell_last,
    input logic                   in_scan_first,
    input logic                   in_scan_last,
    input logic [PILOT_IDX_W-1:0] in_position,
    input logic [            1:0] in_spacing,
    input logic [PILOT_IDX_W-1:0] in_slot,
    input logic [PILOT_SEQ_W-1:0] in_seq_x,
    input logic [PILOT_SEQ_W-1:0] in_seq_y,
    input logic                   out_done,
    input logic                   out_pass,
    input logic                   out_sequence_id,
    input logic [PILOT_IDX_W-1:0] out_shift,
    input logic [PILOT_IDX_W-1:0] out_position
);

  localparam int DWELL_MAX = 8;
  localparam int DWELL_WORDS_W = $clog2(DWELL_MAX * PILOT_SEQ_LEN) + 1;
  localparam int RESULT_DELAY = SCAN_RESULT_STAGE - 1;

  logic [DWELL_WORDS_W-1:0] spacing_words;
  logic [  PILOT_IDX_W-1:0] slot_step;
  logic [DWELL_WORDS_W-1:0] dwell_words;
  logic [DWELL_WORDS_W-1:0] dwell_count_q;
  logic [DWELL_WORDS_W-1:0] first_dwell_words_q;
  logic                     scan_start;

  assign spacing_words = DWELL_WORDS_W'(16) << in_spacing;
  assign slot_step     = PILOT_IDX_W'(4) >> in_spacing;
  assign dwell_words   = in_dwell_first ? DWELL_WORDS_W'(1) : dwell_count_q + 1'b1;
  assign scan_start    = in_scan_first && in_dwell_first;

  // --------------------------------------------------------------------------
  // Words of the current dwell and of the scan's first dwell
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dwell_count_q       <= '0;
      first_dwell_words_q <= '0;
    end else if (in_scan) begin
      dwell_count_q <= dwell_words;
      if (in_scan_first && in_dwell_last) begin
        first_dwell_words_q <= dwell_words;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Scan ends and spacing delayed to the result
  // --------------------------------------------------------------------------
  logic [RESULT_DELAY-1:0]      scan_end_line_q;
  logic [RESULT_DELAY-1:0][1:0] spacing_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_end_line_q <= '0;
      spacing_line_q  <= '0;
    end else begin
      scan_end_line_q <= {scan_end_line_q[RESULT_DELAY-2:0], in_scan && in_scan_last};
      spacing_line_q  <= {spacing_line_q[RESULT_DELAY-2:0], in_spacing};
    end
  end

  // --------------------------------------------------------------------------
  // Previous word
  // --------------------------------------------------------------------------
  logic                   prev_scan_q;
  logic                   prev_dwell_last_q;
  logic                   prev_scan_first_q;
  logic                   prev_scan_last_q;
  logic [PILOT_IDX_W-1:0] prev_position_q;
  logic [            1:0] prev_spacing_q;
  logic [PILOT_IDX_W-1:0] prev_slot_q;
  logic [PILOT_SEQ_W-1:0] prev_seq_x_q;
  logic [PILOT_SEQ_W-1:0] prev_seq_y_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_scan_q       <= 1'b0;
      prev_dwell_last_q <= 1'b0;
      prev_scan_first_q <= 1'b0;
      prev_scan_last_q  <= 1'b0;
      prev_position_q   <= '0;
      prev_spacing_q    <= '0;
      prev_slot_q       <= '0;
      prev_seq_x_q      <= '0;
      prev_seq_y_q      <= '0;
    end else begin
      prev_scan_q       <= in_scan;
      prev_dwell_last_q <= in_dwell_last;
      prev_scan_first_q <= in_scan_first;
      prev_scan_last_q  <= in_scan_last;
      prev_position_q   <= in_position;
      prev_spacing_q    <= in_spacing;
      prev_slot_q       <= in_slot;
      prev_seq_x_q      <= in_seq_x;
      prev_seq_y_q      <= in_seq_y;
    end
  end

  // --------------------------------------------------------------------------
  // Words and settings of a scan
  // --------------------------------------------------------------------------
  a_spacing_code :
  assert property (@(posedge clk) disable iff (!rst_n) in_scan |-> (in_spacing != 2'd3));

  a_position_below_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_scan |-> (DWELL_WORDS_W'(in_position) < spacing_words));

  a_first_dwell_at_position_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_scan |-> (in_scan_first == (in_position == '0)));

  a_scan_starts_after_gap :
  assert property (@(posedge clk) disable iff (!rst_n) (in_scan && !prev_scan_q) |-> scan_start);

  a_dwell_starts_after_dwell :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_scan && in_dwell_first && !scan_start) |->
      (prev_scan_q && prev_dwell_last_q && !prev_scan_last_q));

  a_dwell_follows_dwell :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prev_scan_q && prev_dwell_last_q && !prev_scan_last_q) |-> (!in_scan || in_dwell_first));

  a_scan_last_ends_dwell :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_scan && in_scan_last) |->
      (in_dwell_last && (DWELL_WORDS_W'(in_position) == spacing_words - 1'b1)));

  a_next_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_scan && in_dwell_first && !scan_start) |-> (in_position == prev_position_q + 1'b1));

  a_dwell_settings_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_scan && !in_dwell_first) |->
      ((in_position == prev_position_q) && (in_scan_first == prev_scan_first_q)));

  a_scan_settings_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_scan && !scan_start) |->
      ((in_spacing == prev_spacing_q) && (in_seq_x == prev_seq_x_q) && (in_seq_y == prev_seq_y_q)));

  a_slot_on_grid :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_scan |-> ((in_slot & (slot_step - 1'b1)) == '0));

  a_slot_advances :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_scan && !scan_start) |-> (in_slot == prev_slot_q + slot_step));

  // A dwell is D * P words with D of 1 to 8, the same D in every dwell of a scan
  a_dwell_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_scan && in_dwell_last) |->
      (((dwell_words & (spacing_words - 1'b1)) == '0) && (dwell_words != '0)
          && (dwell_words <= (spacing_words << 3))
          && (in_scan_first || (dwell_words == first_dwell_words_q))));

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------
  a_done_after_scan :
  assert property (@(posedge clk) disable iff (!rst_n) out_done == scan_end_line_q[RESULT_DELAY-1]);

  a_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_done));

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_done |-> !$isunknown(
      {out_pass, out_sequence_id, out_shift, out_position}
  ));

  a_result_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_done |-> (DWELL_WORDS_W'(out_position) < (DWELL_WORDS_W'(16) << spacing_line_q[RESULT_DELAY-1])));

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_scan |-> !$isunknown(in_valid));

endmodule

bind bmj_pilot_scan bmj_pilot_scan_chk u_pilot_scan_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (in_valid),
    .in_scan        (in_scan),
    .in_dwell_first (in_dwell_first),
    .in_dwell_last  (in_dwell_last),
    .in_scan_first  (in_scan_first),
    .in_scan_last   (in_scan_last),
    .in_position    (in_position),
    .in_spacing     (in_spacing),
    .in_slot        (in_slot),
    .in_seq_x       (in_seq_x),
    .in_seq_y       (in_seq_y),
    .out_done       (out_done),
    .out_pass       (out_pass),
    .out_sequence_id(out_sequence_id),
    .out_shift      (out_shift),
    .out_position   (out_position)
);
