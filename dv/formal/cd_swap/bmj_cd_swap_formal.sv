// ============================================================================
// bmj_cd_swap_formal.sv
// Word conservation across coefficient bank swaps
// ============================================================================

// Each input word carries a free tag in a few lanes of both polarizations,
// and each bank write carries a free unit coefficient (1, -j, -1 or j) per
// entry. Units multiply exactly, so the expected output of a word is its own
// tag rotated by the unit of the bank entry that its block must read. The
// reference below follows the swap rules of the unit's specification, not
// the RTL, and compares every output word with the input word LAT_CD_MULT
// clocks earlier. Because the tags are chosen freely on every clock, a word
// that is dropped, repeated, reordered or late differs from the reference
// on some trace, and so does a word that reads the wrong bank or entry.
// Four lanes of each polarization are tagged and the others held at zero.
module bmj_cd_swap_formal
  import bmj_pkg::*;
  import bmj_cd_pkg::*;
#(
    parameter int POINTS    = 256,
    parameter int TAG_LANES = 4,
    parameter int TAG_W     = 2
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      in_valid,
    input logic                                      in_first,
    input logic [TAG_LANES-1:0][1:0][1:0][TAG_W-1:0] in_tag,
    input logic                                      write_valid,
    input logic [   STEP_W-1:0]                      write_step,
    input logic [GEN_LANES-1:0][1:0]                 write_unit,
    input logic                                      ready
);

  localparam int LOG2N = $clog2(POINTS);
  localparam int BLOCK_CLOCKS = POINTS / FFT_LANES;
  localparam int STEPS = (POINTS / 2 + 1 + GEN_LANES - 1) / GEN_LANES;
  localparam int POS_W = $clog2(BLOCK_CLOCKS + 1);
  localparam int CLOCK_W = (BLOCK_CLOCKS > 1) ? $clog2(BLOCK_CLOCKS) : 1;
  localparam int LAT = LAT_CD_MULT;
  localparam int POLS = 2;

  typedef logic [1:0] unit_t;
  localparam unit_t UNIT_ONE = 2'd0;

  typedef logic signed [TAG_W:0] tag_t;
  typedef tag_t [1:0] tag_pair_t;

  // Lanes 0, 1, 2 and 255 hold bins 0, N/2, N/4 and the last position of
  // a clock, so the first and last write steps are both read
  function automatic int tag_lane(int index);
    case (index)
      0:       return 0;
      1:       return 1;
      2:       return 2;
      default: return FFT_LANES - 1;
    endcase
  endfunction

  function automatic int tag_index(int lane);
    for (int i = 0; i < TAG_LANES; i++) begin
      if (tag_lane(i) == lane) return i;
    end
    return -1;
  endfunction

  function automatic int tag_entry(int index, int position);
    return bank_index(position * FFT_LANES + tag_lane(index), LOG2N);
  endfunction

  function automatic cpx_t unit_coef(unit_t unit);
    case (unit)
      2'd0:    return '{re: 16'sd16384, im: 16'sd0};
      2'd1:    return '{re: 16'sd0, im: -16'sd16384};
      2'd2:    return '{re: -16'sd16384, im: 16'sd0};
      default: return '{re: 16'sd0, im: 16'sd16384};
    endcase
  endfunction

  // (re, im) times 1, -j, -1, j
  function automatic tag_pair_t rotate(tag_pair_t value, unit_t unit);
    case (unit)
      2'd0:    return value;
      2'd1:    return '{value[0], -value[1]};
      2'd2:    return '{-value[1], -value[0]};
      default: return '{-value[0], value[1]};
    endcase
  endfunction

  function automatic tag_t tag_of(logic [TAG_W-1:0] bits);
    return tag_t'(signed'(bits));
  endfunction

  // --------------------------------------------------------------------------
  // Design under proof
  // --------------------------------------------------------------------------
  bank_wr_t                    bank_write;
  cpx_t        [FFT_LANES-1:0] word_x;
  cpx_t        [FFT_LANES-1:0] word_y;
  logic                        out_taken;
  logic                        out_valid;
  logic                        out_first;
  cpx_t        [FFT_LANES-1:0] out_x;
  cpx_t        [FFT_LANES-1:0] out_y;
  logic                        out_bank_valid;
  logic signed [   DISP_W-1:0] out_disp_active;
  logic                        out_bank_swap;

  always_comb begin
    bank_write.valid = write_valid;
    bank_write.step  = write_step;
    bank_write.disp  = '0;
    for (int g = 0; g < GEN_LANES; g++) begin
      bank_write.data[g] = unit_coef(write_unit[g]);
    end
  end

  // Untagged lanes stay at zero, so the solver drops their multipliers
  for (genvar l = 0; l < FFT_LANES; l++) begin : g_word
    localparam int Index = tag_index(l);
    if (Index >= 0) begin : g_tagged
      assign word_x[l] = '{
              re: SAMPLE_W'(tag_of(in_tag[Index][0][1])),
              im: SAMPLE_W'(tag_of(in_tag[Index][0][0]))
          };
      assign word_y[l] = '{
              re: SAMPLE_W'(tag_of(in_tag[Index][1][1])),
              im: SAMPLE_W'(tag_of(in_tag[Index][1][0]))
          };
    end else begin : g_zero
      assign word_x[l] = '0;
      assign word_y[l] = '0;
    end
  end

  bmj_cd_mult #(
      .POINTS(POINTS)
  ) u_mult (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_bank        (bank_write),
      .in_ready       (ready),
      .out_taken      (out_taken),
      .in_valid       (in_valid),
      .in_first       (in_first),
      .in_x           (word_x),
      .in_y           (word_y),
      .out_valid      (out_valid),
      .out_first      (out_first),
      .out_x          (out_x),
      .out_y          (out_y),
      .out_bank_valid (out_bank_valid),
      .out_disp_active(out_disp_active),
      .out_bank_swap  (out_bank_swap)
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
  // Generator handshake
  // --------------------------------------------------------------------------
  // The generator writes steps 0 to STEPS-1 in order and may restart at
  // step 0 at any time. A bank is offered only after the last step has been
  // written since the last swap or reset, no write is made while it is
  // offered, and the offer holds until it is taken. Written steps are
  // counted rather than collected as a set, because a set forces the solver
  // to rule out every short sequence by exhaustion.
  localparam int COUNT_W = $clog2(STEPS + 1);

  logic [COUNT_W-1:0] written_q;
  logic               ready_q;
  logic               taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      ready_q   <= 1'b0;
      taken_q   <= 1'b0;
    end else begin
      ready_q <= ready;
      taken_q <= out_taken;
      if (out_taken) begin
        written_q <= '0;
      end else if (write_valid) begin
        written_q <= COUNT_W'(write_step) + COUNT_W'(1);
      end
    end
  end

  always_comb begin
    if (!rst_n) assume (!ready && !write_valid);
    assume (!(ready && write_valid));
    assume (!write_valid || write_step == '0 || write_step == STEP_W'(written_q));
    assume (!ready || written_q == COUNT_W'(STEPS));
    if (!initial_q) assume (!(ready_q && !taken_q) || ready);
  end

  // --------------------------------------------------------------------------
  // Reference: block position of the input word
  // --------------------------------------------------------------------------
  // Position BLOCK_CLOCKS marks a word outside any block, whose coefficient
  // the specification leaves open
  logic [POS_W-1:0] position_q;
  logic [POS_W-1:0] position;

  always_comb begin
    if (in_first) begin
      position = '0;
    end else if (position_q == POS_W'(BLOCK_CLOCKS)) begin
      position = position_q;
    end else begin
      position = position_q + POS_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= POS_W'(BLOCK_CLOCKS);
    end else begin
      position_q <= position;
    end
  end

  // --------------------------------------------------------------------------
  // Reference: word entering the multiplier
  // --------------------------------------------------------------------------
  logic                                           enter_valid_q;
  logic                                           enter_first_q;
  logic [    POS_W-1:0]                           enter_position_q;
  logic [TAG_LANES-1:0][POLS-1:0][1:0][TAG_W-1:0] enter_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enter_valid_q    <= 1'b0;
      enter_first_q    <= 1'b0;
      enter_position_q <= POS_W'(BLOCK_CLOCKS);
    end else begin
      enter_valid_q    <= in_valid;
      enter_first_q    <= in_first;
      enter_position_q <= position;
    end
  end

  always_ff @(posedge clk) begin
    enter_tag_q <= in_tag;
  end

  // --------------------------------------------------------------------------
  // Reference: banks and swap rule
  // --------------------------------------------------------------------------
  // A block whose first word finds a complete bank waiting uses that bank in
  // every word and the swap is reported in that clock. Any other block uses
  // the active bank, or passes data unchanged before the first swap.
  logic                                         active_q;
  logic                                         active_valid_q;
  logic                                         swap;
  logic                                         word_bank;
  logic                                         word_bank_valid;
  unit_t [1:0][TAG_LANES-1:0][BLOCK_CLOCKS-1:0] mirror_q;
  logic  [1:0][TAG_LANES-1:0][BLOCK_CLOCKS-1:0] defined_q = '0;

  // Later words of a block read the active bank, which its first word chose
  assign swap            = enter_first_q && ready;
  assign word_bank       = swap ? !active_q : active_q;
  assign word_bank_valid = swap || active_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      active_valid_q <= 1'b0;
    end else if (swap) begin
      active_q       <= !active_q;
      active_valid_q <= 1'b1;
    end
  end

  // Writes land in the bank that is not active
  for (genvar b = 0; b < 2; b++) begin : g_mirror_bank
    for (genvar i = 0; i < TAG_LANES; i++) begin : g_mirror_lane
      for (genvar c = 0; c < BLOCK_CLOCKS; c++) begin : g_mirror_clock
        localparam int Entry = tag_entry(i, c);
        always_ff @(posedge clk) begin
          if (write_valid && active_q != 1'(b) && write_step == STEP_W'(Entry / GEN_LANES)) begin
            mirror_q[b][i][c]  <= write_unit[Entry%GEN_LANES];
            defined_q[b][i][c] <= 1'b1;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reference: expected words, LAT_CD_MULT clocks from the input
  // --------------------------------------------------------------------------
  logic      [      LAT-1:1]                          expect_valid_q;
  logic      [      LAT-1:1]                          expect_first_q;
  logic      [      LAT-1:1]                          expect_swap_q;
  logic      [      LAT-1:1]                          expect_bank_valid_q;
  logic      [      LAT-1:1]                          expect_check_q;
  tag_pair_t [      LAT-1:1][TAG_LANES-1:0][POLS-1:0] expect_tag_q;
  tag_pair_t [TAG_LANES-1:0][     POLS-1:0]           expect_tag;
  logic                                               enter_check;

  assign enter_check = (enter_position_q != POS_W'(BLOCK_CLOCKS));

  always_comb begin
    for (int i = 0; i < TAG_LANES; i++) begin
      for (int p = 0; p < POLS; p++) begin
        unit_t     unit;
        tag_pair_t value;
        unit = UNIT_ONE;
        if (word_bank_valid && enter_check) begin
          unit = mirror_q[word_bank][i][enter_position_q[POS_W-1:0]];
        end
        value = '{tag_of(enter_tag_q[i][p][1]), tag_of(enter_tag_q[i][p][0])};
        expect_tag[i][p] = rotate(value, unit);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_q      <= '0;
      expect_first_q      <= '0;
      expect_swap_q       <= '0;
      expect_bank_valid_q <= '0;
      expect_check_q      <= '0;
    end else begin
      expect_valid_q[1]      <= enter_valid_q;
      expect_first_q[1]      <= enter_first_q;
      expect_swap_q[1]       <= swap;
      expect_bank_valid_q[1] <= word_bank_valid;
      expect_check_q[1]      <= enter_check;
      for (int s = 2; s < LAT; s++) begin
        expect_valid_q[s]      <= expect_valid_q[s-1];
        expect_first_q[s]      <= expect_first_q[s-1];
        expect_swap_q[s]       <= expect_swap_q[s-1];
        expect_bank_valid_q[s] <= expect_bank_valid_q[s-1];
        expect_check_q[s]      <= expect_check_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    expect_tag_q[1] <= expect_tag;
    for (int s = 2; s < LAT; s++) begin
      expect_tag_q[s] <= expect_tag_q[s-1];
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    if (!initial_q && rst_n) begin
      // Swap exactly when a block finds a complete bank waiting
      assert (out_taken == swap);

      // Every word leaves once, in order, LAT_CD_MULT clocks after it entered
      assert (out_valid == expect_valid_q[LAT-1]);
      assert (out_first == expect_first_q[LAT-1]);
      assert (out_bank_swap == expect_swap_q[LAT-1]);
      assert (out_bank_valid == expect_bank_valid_q[LAT-1]);
    end
  end

  // Its samples are its own, times the coefficient of its block's bank
  for (genvar i = 0; i < TAG_LANES; i++) begin : g_check
    localparam int Lane = tag_lane(i);
    always_comb begin
      if (!initial_q && rst_n && expect_check_q[LAT-1]) begin
        assert (out_x[Lane].re == SAMPLE_W'(expect_tag_q[LAT-1][i][0][1]));
        assert (out_x[Lane].im == SAMPLE_W'(expect_tag_q[LAT-1][i][0][0]));
        assert (out_y[Lane].re == SAMPLE_W'(expect_tag_q[LAT-1][i][1][1]));
        assert (out_y[Lane].im == SAMPLE_W'(expect_tag_q[LAT-1][i][1][0]));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Helper invariants
  // --------------------------------------------------------------------------
  // These tie the reference to the multiplier's own state so that the proof
  // closes by induction. They are proved like every other assertion.
  always_comb begin
    if (!initial_q && rst_n) begin
      assert (u_mult.active_q == active_q);
      assert (u_mult.active_valid_q == active_valid_q);
      if (enter_check) begin
        assert (u_mult.clock_s0 == enter_position_q[CLOCK_W-1:0]);
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_helper_bank
    for (genvar i = 0; i < TAG_LANES; i++) begin : g_helper_lane
      for (genvar c = 0; c < BLOCK_CLOCKS; c++) begin : g_helper_clock
        localparam int Entry = tag_entry(i, c);
        always_comb begin
          if (!initial_q) begin
            assert (!defined_q[b][i][c] || u_mult.bank_q[b][Entry] == unit_coef(mirror_q[b][i][c]));
          end
          if (!initial_q && rst_n) begin
            assert (!(active_valid_q && active_q == 1'(b)) || defined_q[b][i][c]);
            assert (!(written_q > COUNT_W'(Entry / GEN_LANES) && active_q != 1'(b))
                    || defined_q[b][i][c]);
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reachability
  // --------------------------------------------------------------------------
  // A swap block leaving right behind a checked valid word of the old bank
  logic out_checked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_checked_q <= 1'b0;
    end else begin
      out_checked_q <= out_valid && expect_check_q[LAT-1];
    end
  end

  always_comb begin
    if (!initial_q && rst_n) begin
      cover (out_bank_swap && out_valid && expect_check_q[LAT-1] && out_checked_q);
    end
  end

endmodule
