// ============================================================================
// bmj_fec_framer_chk.sv
// Assertions of the FEC output framer
// ============================================================================

module bmj_fec_framer_chk
  import bmj_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        in_valid,
    input pilot_info_t [          1:0] in_pilot_info,
    input logic                        out_frame_valid,
    input logic        [SAT_CNT_W-1:0] out_sats,
    input logic        [     SYMS-1:0] out_pilot_x,
    input logic        [     SYMS-1:0] out_pilot_y,
    input logic        [     SYMS-1:0] out_pilot_start_x,
    input logic        [     SYMS-1:0] out_pilot_start_y,
    input pilot_info_t [          1:0] out_pilot_info
);

  // --------------------------------------------------------------------------
  // Reference delay line, cleared by reset
  // --------------------------------------------------------------------------
  logic        [LAT_FEC-1:0]      valid_q;
  pilot_info_t [LAT_FEC-1:0][1:0] info_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      info_q  <= '0;
    end else begin
      valid_q <= {valid_q[LAT_FEC-2:0], in_valid};
      info_q  <= {info_q[LAT_FEC-2:0], in_pilot_info};
    end
  end

  // --------------------------------------------------------------------------
  // Expected pilot grid of the output word
  // --------------------------------------------------------------------------
  // Pilot j sits at position + j * P and carries sequence symbol index + j
  logic [SYMS-1:0] grid      [2];
  logic [SYMS-1:0] grid_start[2];
  logic [SYMS-1:0] mask      [2];
  logic [SYMS-1:0] start     [2];

  assign mask[0]  = out_pilot_x;
  assign mask[1]  = out_pilot_y;
  assign start[0] = out_pilot_start_x;
  assign start[1] = out_pilot_start_y;

  function automatic logic [SYMS-1:0] expected_grid(pilot_info_t info, logic start_only);
    logic [SYMS-1:0] result;
    int spacing;
    int symbol;
    result  = '0;
    spacing = 16 << int'(info.spacing);
    for (int j = 0; j < SYMS; j++) begin
      symbol = int'(info.position) + j * spacing;
      if ((int'(info.position) < spacing) && (symbol < SYMS)) begin
        result[symbol] = !start_only || (((int'(info.index) + j) % PILOT_SEQ_LEN) == 0);
      end
    end
    return result;
  endfunction

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      grid[p]       = expected_grid(out_pilot_info[p], 1'b0);
      grid_start[p] = expected_grid(out_pilot_info[p], 1'b1);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_frame_valid == valid_q[LAT_FEC-1]);

  a_pilot_info_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_pilot_info == info_q[LAT_FEC-1]);

  // Saturations are counted only in valid words
  a_sats_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !out_frame_valid |-> (out_sats == '0));

  a_sats_bound :
  assert property (@(posedge clk) disable iff (!rst_n) out_sats <= SAT_CNT_W'(4 * SYMS));

  for (genvar p = 0; p < 2; p++) begin : g_pol
    // Masks and starts are zero unless the word is valid and locked
    a_pilot_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      !out_frame_valid || (out_pilot_info[p].state != PILOT_LOCKED)
      |-> (mask[p] == '0) && (start[p] == '0));

    a_pilot_grid :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_frame_valid && (out_pilot_info[p].state == PILOT_LOCKED)
      |-> (mask[p] == grid[p]) && (start[p] == grid_start[p]));

    a_pilot_start_one :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        start[p]
    ) && ((start[p] & ~mask[p]) == '0));
  end

endmodule

bind bmj_fec_framer bmj_fec_framer_chk u_fec_framer_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .in_valid         (in_side.valid),
    .in_pilot_info    (in_pilot_info),
    .out_frame_valid  (out_frame_valid),
    .out_sats         (out_sats),
    .out_pilot_x      (out_pilot_x),
    .out_pilot_y      (out_pilot_y),
    .out_pilot_start_x(out_pilot_start_x),
    .out_pilot_start_y(out_pilot_start_y),
    .out_pilot_info   (out_pilot_info)
);
