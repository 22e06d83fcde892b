// ============================================================================
// bmj_cd_chk.sv
// Bank swap and bank ownership assertions
// ============================================================================

module bmj_cd_chk
  import bmj_pkg::*;
  import bmj_cd_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 in_valid,
    input logic                 in_first,
    input cpx_t [FFT_LANES-1:0] in_x,
    input cpx_t [FFT_LANES-1:0] in_y,
    input cpx_t [FFT_LANES-1:0] coef_s1,
    input logic                 out_valid,
    input cpx_t [FFT_LANES-1:0] out_x,
    input cpx_t [FFT_LANES-1:0] out_y,
    input logic                 in_write,
    input logic                 in_ready,
    input logic                 out_taken,
    input logic                 first_s0,
    input logic                 swap_s0,
    input logic                 active_q,
    input logic                 read_bank_s0,
    input logic                 out_first,
    input logic                 out_bank_swap,
    input logic                 out_bank_valid
);

  // --------------------------------------------------------------------------
  // Swap only at a block boundary
  // --------------------------------------------------------------------------
  swap_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) swap_s0 |-> first_s0);

  active_changes_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(active_q) |-> $past(first_s0));

  one_bank_per_block :
  assert property (@(posedge clk) disable iff (!rst_n) !first_s0 |-> read_bank_s0 == $past(
      read_bank_s0
  ));

  swap_event_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) out_bank_swap |-> out_first);

  // --------------------------------------------------------------------------
  // Bank ownership
  // --------------------------------------------------------------------------
  write_not_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n) in_write |-> read_bank_s0 != !active_q);

  no_write_while_ready :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> !in_write);

  ready_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready && !out_taken |=> in_ready);

  taken_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) out_taken |-> in_ready);

  waiting_bank_taken :
  assert property (@(posedge clk) disable iff (!rst_n) first_s0 && in_ready |-> out_taken);

  // --------------------------------------------------------------------------
  // Word conservation
  // --------------------------------------------------------------------------
  // Every word leaves once, in order, LAT_CD_MULT clocks after it entered,
  // swap blocks included. Words in flight at a reset leave unmarked.
  localparam int LAT = LAT_CD_MULT;
  localparam int SETTLE_W = $clog2(LAT + 1);
  localparam int SUM_W = 2 * SAMPLE_W + 1;

  logic [SETTLE_W-1:0]                               settled_q;
  logic [     LAT-1:0]                               valid_q;
  logic [     LAT-1:0]                               first_q;
  logic [     LAT-2:0]                               swap_q;
  cpx_t [     LAT-1:0][          1:0][FFT_LANES-1:0] word_q;
  cpx_t [         2:0][FFT_LANES-1:0]                coef_q;
  cpx_t [         1:0][FFT_LANES-1:0]                expect_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else if (settled_q != SETTLE_W'(LAT)) begin
      settled_q <= settled_q + SETTLE_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    valid_q <= {valid_q[LAT-2:0], in_valid};
    first_q <= {first_q[LAT-2:0], in_first};
    swap_q  <= {swap_q[LAT-3:0], out_taken};
    word_q  <= {word_q[LAT-2:0], {in_y, in_x}};
    coef_q  <= {coef_q[1:0], coef_s1};
  end

  // Product of section 3 of the unit's specification: round half up, drop
  // COEF_FRAC bits, saturate
  function automatic logic signed [SAMPLE_W-1:0] scale(logic signed [SUM_W-1:0] sum);
    logic signed [SUM_W-1:0] shifted;
    shifted = (sum + (SUM_W'(1) <<< (COEF_FRAC - 1))) >>> COEF_FRAC;
    if (shifted > SUM_W'(32767)) return 16'sd32767;
    if (shifted < -SUM_W'(32768)) return -16'sd32768;
    return SAMPLE_W'(shifted);
  endfunction

  function automatic cpx_t product(cpx_t sample, cpx_t coef);
    cpx_t result;
    result.re = scale(SUM_W'(sample.re * coef.re) - SUM_W'(sample.im * coef.im));
    result.im = scale(SUM_W'(sample.re * coef.im) + SUM_W'(sample.im * coef.re));
    return result;
  endfunction

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int l = 0; l < FFT_LANES; l++) begin
        expect_word[p][l] = product(word_q[LAT-1][p][l], coef_q[2][l]);
      end
    end
  end

  word_marks_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_q == SETTLE_W'(LAT) |-> out_valid == valid_q[LAT-1] && out_first == first_q[LAT-1]);

  flight_discarded_at_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_q != SETTLE_W'(LAT) |-> !out_valid && !out_first && !out_bank_swap);

  swap_leaves_with_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_q == SETTLE_W'(LAT) |-> out_bank_swap == swap_q[LAT-2]);

  // Only valid words are compared, because an unreset pipeline holds unknown
  // data in the words that follow a reset
  word_samples_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_q == SETTLE_W'(LAT) && out_valid |-> out_x == expect_word[0] && out_y == expect_word[1]);

  // --------------------------------------------------------------------------
  // Bank valid mark
  // --------------------------------------------------------------------------
  // Low after a reset until the first swap block leaves, so the mark always
  // describes the word at the output
  logic           taken_q;
  logic [LAT-2:0] expect_bank_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q             <= 1'b0;
      expect_bank_valid_q <= '0;
    end else begin
      if (out_taken) begin
        taken_q <= 1'b1;
      end
      expect_bank_valid_q <= {expect_bank_valid_q[LAT-3:0], out_taken || taken_q};
    end
  end

  bank_valid_with_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_bank_valid == expect_bank_valid_q[LAT-2]);

endmodule

bind bmj_cd_mult bmj_cd_chk u_cd_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid),
    .in_first      (in_first),
    .in_x          (in_x),
    .in_y          (in_y),
    .coef_s1       (coef_s1),
    .out_valid     (out_valid),
    .out_x         (out_x),
    .out_y         (out_y),
    .in_write      (in_bank.valid),
    .in_ready      (in_ready),
    .out_taken     (out_taken),
    .first_s0      (first_s0),
    .swap_s0       (swap_s0),
    .active_q      (active_q),
    .read_bank_s0  (read_bank_s0),
    .out_first     (out_first),
    .out_bank_swap (out_bank_swap),
    .out_bank_valid(out_bank_valid)
);
