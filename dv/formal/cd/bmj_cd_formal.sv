// ============================================================================
// bmj_cd_formal.sv
// Bank swap and ownership properties, small build
// ============================================================================

module bmj_cd_formal (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 in_apply,
    input logic signed [   bmj_pkg::DISP_W-1:0] in_disp,
    input logic        [bmj_pkg::CD_EDGE_W-1:0] in_edge,
    input logic                                 in_valid,
    input logic                                 in_first
);

  import bmj_pkg::*;

  localparam int POINTS = 256;
  localparam int DISP_MAX = 12000;

  // --------------------------------------------------------------------------
  // Design under proof
  // --------------------------------------------------------------------------
  bmj_cd_pkg::bank_wr_t                 coef_mult_bank;
  logic                                 coef_mult_ready;
  logic                                 mult_coef_taken;
  logic                                 out_busy;
  logic                                 out_valid;
  logic                                 out_first;
  cpx_t                 [FFT_LANES-1:0] out_x;
  cpx_t                 [FFT_LANES-1:0] out_y;
  logic                                 out_bank_valid;
  logic signed          [   DISP_W-1:0] out_disp_active;
  logic                                 out_bank_swap;

  bmj_cd_coef #(
      .POINTS  (POINTS),
      .DISP_MAX(DISP_MAX)
  ) u_coef (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_apply (in_apply),
      .in_disp  (in_disp),
      .in_edge  (in_edge),
      .out_bank (coef_mult_bank),
      .out_ready(coef_mult_ready),
      .in_taken (mult_coef_taken),
      .out_busy (out_busy)
  );

  bmj_cd_mult #(
      .POINTS(POINTS)
  ) u_mult (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_bank        (coef_mult_bank),
      .in_ready       (coef_mult_ready),
      .out_taken      (mult_coef_taken),
      .in_valid       (in_valid),
      .in_first       (in_first),
      .in_x           ('0),
      .in_y           ('0),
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
  // Bank owner seen from the ports
  // --------------------------------------------------------------------------
  // The multiplier reads the active bank and the generator writes the other.
  // A swap hands the shadow bank to the reader in the clock of the pulse.
  logic first_q;
  logic ready_q;
  logic taken_q;
  logic active_q;
  logic read_bank;
  logic write_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q  <= 1'b0;
      ready_q  <= 1'b0;
      taken_q  <= 1'b0;
      active_q <= 1'b0;
    end else begin
      first_q <= in_first;
      ready_q <= coef_mult_ready;
      taken_q <= mult_coef_taken;
      if (mult_coef_taken) active_q <= !active_q;
    end
  end

  assign read_bank  = mult_coef_taken ? !active_q : active_q;
  assign write_bank = !active_q;

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!initial_q && rst_n) begin
      // Swap only at a block boundary
      assert (!mult_coef_taken || first_q);
      assert (!out_bank_swap || out_first);

      // A bank is written only while the multiplier is not reading it
      assert (!coef_mult_bank.valid || write_bank != read_bank);
      assert (!(coef_mult_ready && coef_mult_bank.valid));

      // A finished bank waits for its boundary
      assert (!(ready_q && !taken_q) || coef_mult_ready);
      assert (!mult_coef_taken || coef_mult_ready);

      cover (mult_coef_taken && taken_q == 1'b0 && ready_q);
    end
  end

endmodule
