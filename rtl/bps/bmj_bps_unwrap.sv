// ============================================================================
// bmj_bps_unwrap.sv
// Quadrant unwrap and cycle-slip detection
// ============================================================================

module bmj_bps_unwrap
  import bmj_pkg::*;
#(
    parameter int SYMBOLS = SYMS,
    parameter int INDEX_W = 5
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic        [              7:0] cfg_slip_threshold,
    input  logic        [      INDEX_W-1:0] in_index          [SYMBOLS],
    input  logic                            in_valid,
    input  logic                            in_locked,
    input  logic                            in_count,
    output logic signed [      INDEX_W-1:0] out_search        [SYMBOLS],
    output logic        [              1:0] out_quadrant      [SYMBOLS],
    output logic        [$clog2(SYMBOLS):0] out_slips
);

  localparam int JUMP_W = INDEX_W + 1;
  localparam int HALF = 1 << (INDEX_W - 1);
  localparam int QUARTER = 2 * HALF;
  localparam int PHASE_SHIFT = 6 - INDEX_W;  // a quarter turn is 64 in the top byte
  localparam int COUNT_W = $clog2(SYMBOLS) + 1;
  localparam int GROUP = 8;
  localparam int GROUPS = SYMBOLS / GROUP;
  localparam int GROUP_W = $clog2(GROUP) + 1;

  // The turn prefix reaches back 63 symbols and the slip count takes whole
  // groups, and the phase scaling needs 2 to 6 index bits
  if ((SYMBOLS < GROUP) || (SYMBOLS > 64) || ((SYMBOLS % GROUP) != 0)) begin : g_bad_symbols
    $error("bmj_bps_unwrap: SYMBOLS must be a multiple of 8 from 8 to 64");
  end

  if ((INDEX_W < 2) || (INDEX_W > 6)) begin : g_bad_index
    $error("bmj_bps_unwrap: INDEX_W must be 2 to 6");
  end

  // --------------------------------------------------------------------------
  // Estimates and jumps, held through invalid words
  // --------------------------------------------------------------------------
  // The search phase is index - 16 in steps of pi/64. Flipping the top bit
  // gives it as a signed number.
  logic signed [INDEX_W-1:0] search    [SYMBOLS];
  logic signed [INDEX_W-1:0] held_q;
  logic signed [INDEX_W-1:0] search_s1 [SYMBOLS];
  logic signed [ JUMP_W-1:0] jump_s1   [SYMBOLS];
  logic                      valid_s1;
  logic                      locked_s1;
  logic                      count_s1;
  logic                      valid_s4;
  logic                      locked_s4;

  always_comb begin
    for (int i = 0; i < SYMBOLS; i++) begin
      search[i] = {~in_index[i][INDEX_W-1], in_index[i][INDEX_W-2:0]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (in_valid) begin
      held_q <= search[SYMBOLS-1];
    end
  end

  bmj_delay_ctl #(
      .WIDTH (3),
      .STAGES(1)
  ) u_control_s1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({in_valid, in_locked, in_count}),
      .out_data({valid_s1, locked_s1, count_s1})
  );

  bmj_delay_ctl #(
      .WIDTH (2),
      .STAGES(3)
  ) u_control_s4 (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({valid_s1, locked_s1}),
      .out_data({valid_s4, locked_s4})
  );

  always_ff @(posedge clk) begin
    for (int i = 0; i < SYMBOLS; i++) begin
      search_s1[i] <= in_valid ? search[i] : held_q;
    end
    jump_s1[0] <= in_valid ? JUMP_W'(search[0]) - JUMP_W'(held_q) : '0;
    for (int i = 1; i < SYMBOLS; i++) begin
      jump_s1[i] <= in_valid ? JUMP_W'(search[i]) - JUMP_W'(search[i-1]) : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Quarter-turn decisions and slips
  // --------------------------------------------------------------------------
  // A jump beyond a quarter of the search range is taken as a quarter turn
  // the other way. What is left after that decision is the phase change, and
  // a change larger than the threshold is counted as a slip. A locked word
  // takes no quarter turn, and its slips and those next to a change of the
  // phase source are not counted.
  logic        [        1:0] turn_s2   [SYMBOLS];
  logic        [SYMBOLS-1:0] slip_s2;
  logic signed [ JUMP_W-1:0] rest      [SYMBOLS];
  logic        [        1:0] turn      [SYMBOLS];
  logic        [        7:0] rest_phase[SYMBOLS];

  always_comb begin
    for (int i = 0; i < SYMBOLS; i++) begin
      if (locked_s1) begin
        turn[i] = 2'd0;
        rest[i] = jump_s1[i];
      end else if (jump_s1[i] < -JUMP_W'(HALF)) begin
        turn[i] = 2'd1;
        rest[i] = jump_s1[i] + JUMP_W'(QUARTER);
      end else if (jump_s1[i] > JUMP_W'(HALF)) begin
        turn[i] = 2'd3;
        rest[i] = jump_s1[i] - JUMP_W'(QUARTER);
      end else begin
        turn[i] = 2'd0;
        rest[i] = jump_s1[i];
      end
      rest_phase[i] = (rest[i] < 0) ? 8'(-rest[i]) << PHASE_SHIFT : 8'(rest[i]) << PHASE_SHIFT;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SYMBOLS; i++) begin
      turn_s2[i] <= turn[i];
      slip_s2[i] <= valid_s1 && count_s1 && (rest_phase[i] > cfg_slip_threshold);
    end
  end

  // --------------------------------------------------------------------------
  // Parallel prefix of quarter turns, modulo 4
  // --------------------------------------------------------------------------
  logic [1:0] prefix_s3[SYMBOLS];
  logic [1:0] prefix_s4[SYMBOLS];

  always_ff @(posedge clk) begin
    for (int i = 0; i < SYMBOLS; i++) begin
      prefix_s3[i] <= turn_s2[i]
                    + ((i >= 1) ? turn_s2[(i>=1)?i-1:0] : 2'd0)
                    + ((i >= 2) ? turn_s2[(i>=2)?i-2:0] : 2'd0)
                    + ((i >= 3) ? turn_s2[(i>=3)?i-3:0] : 2'd0)
                    + ((i >= 4) ? turn_s2[(i>=4)?i-4:0] : 2'd0)
                    + ((i >= 5) ? turn_s2[(i>=5)?i-5:0] : 2'd0)
                    + ((i >= 6) ? turn_s2[(i>=6)?i-6:0] : 2'd0)
                    + ((i >= 7) ? turn_s2[(i>=7)?i-7:0] : 2'd0);
    end
    for (int i = 0; i < SYMBOLS; i++) begin
      prefix_s4[i] <= prefix_s3[i]
                    + ((i >= 8) ? prefix_s3[(i>=8)?i-8:0] : 2'd0)
                    + ((i >= 16) ? prefix_s3[(i>=16)?i-16:0] : 2'd0)
                    + ((i >= 24) ? prefix_s3[(i>=24)?i-24:0] : 2'd0)
                    + ((i >= 32) ? prefix_s3[(i>=32)?i-32:0] : 2'd0)
                    + ((i >= 40) ? prefix_s3[(i>=40)?i-40:0] : 2'd0)
                    + ((i >= 48) ? prefix_s3[(i>=48)?i-48:0] : 2'd0)
                    + ((i >= 56) ? prefix_s3[(i>=56)?i-56:0] : 2'd0);
    end
  end

  // --------------------------------------------------------------------------
  // Slip count
  // --------------------------------------------------------------------------
  logic [GROUP_W-1:0] group_slips_s3[GROUPS];
  logic [COUNT_W-1:0] slips_total;
  logic [COUNT_W-1:0] slips_s4;

  always_comb begin
    slips_total = '0;
    for (int g = 0; g < GROUPS; g++) begin
      slips_total = slips_total + COUNT_W'(group_slips_s3[g]);
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      group_slips_s3[g] <= GROUP_W'($countones(slip_s2[GROUP*g+:GROUP]));
    end
    slips_s4 <= slips_total;
  end

  // --------------------------------------------------------------------------
  // Quadrant carried from word to word
  // --------------------------------------------------------------------------
  logic        [        1:0] quadrant_base_q;
  logic signed [INDEX_W-1:0] search_s2       [SYMBOLS];
  logic signed [INDEX_W-1:0] search_s3       [SYMBOLS];
  logic signed [INDEX_W-1:0] search_s4       [SYMBOLS];

  // Only valid words turn the base. After a reset of under four clocks the
  // prefix still holds turns of words from before it, which would offset the
  // quadrant from then on. A locked word, valid or not, clears the base, so
  // the first word after a lock is unwrapped from quadrant zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quadrant_base_q <= '0;
    end else if (locked_s4) begin
      quadrant_base_q <= '0;
    end else if (valid_s4) begin
      quadrant_base_q <= quadrant_base_q + prefix_s4[SYMBOLS-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SYMBOLS; i++) begin
      search_s2[i]    <= search_s1[i];
      search_s3[i]    <= search_s2[i];
      search_s4[i]    <= search_s3[i];
      out_search[i]   <= search_s4[i];
      out_quadrant[i] <= locked_s4 ? 2'd0 : quadrant_base_q + prefix_s4[i];
    end
    out_slips <= slips_s4;
  end

endmodule
