// ============================================================================
// bmj_pilot_formal.sv
// Exact delay of the disabled pilot unit
// ============================================================================

module bmj_pilot_formal (
    input logic                                    clk,
    input logic                                    rst_n,
    input bmj_pkg::cpx_t       [bmj_pkg::SYMS-1:0] in_x,
    input bmj_pkg::cpx_t       [bmj_pkg::SYMS-1:0] in_y,
    input bmj_pkg::side_t                          in_side,
    input bmj_pkg::theta_t     [bmj_pkg::SYMS-1:0] in_phase,
    input bmj_pkg::pilot_cfg_t                     in_cfg
);

  import bmj_pkg::*;

  localparam int AGE_W = 6;

  // Symbols 0 and 63 are free, and the others are tied to zero so that
  // synthesis removes their datapath and the check stays small
  localparam logic [SYMS-1:0] FREE_SYMBOLS = {1'b1, {(SYMS - 2) {1'b0}}, 1'b1};

  // Every word disabled in the proof, free in the cover
`ifdef PILOT_FORMAL_ENABLE_FREE
  localparam bit ENABLE_FREE = 1'b1;
`else
  localparam bit ENABLE_FREE = 1'b0;
`endif

  // --------------------------------------------------------------------------
  // Design under proof
  // --------------------------------------------------------------------------
  cpx_t   [SYMS-1:0] dut_x;
  cpx_t   [SYMS-1:0] dut_y;
  theta_t [SYMS-1:0] dut_phase;

  for (genvar i = 0; i < SYMS; i++) begin : g_symbol
    assign dut_x[i]     = FREE_SYMBOLS[i] ? in_x[i] : '0;
    assign dut_y[i]     = FREE_SYMBOLS[i] ? in_y[i] : '0;
    assign dut_phase[i] = FREE_SYMBOLS[i] ? in_phase[i] : '0;
  end

  cpx_t        [SYMS-1:0]           out_x;
  cpx_t        [SYMS-1:0]           out_y;
  side_t                            out_side;
  theta_t      [     1:0][SYMS-1:0] out_phase;
  pilot_info_t [     1:0]           out_info;

  bmj_pilot u_pilot (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_x     (dut_x),
      .in_y     (dut_y),
      .in_side  (in_side),
      .in_phase (dut_phase),
      .in_cfg   (in_cfg),
      .out_x    (out_x),
      .out_y    (out_y),
      .out_side (out_side),
      .out_phase(out_phase),
      .out_info (out_info)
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
    if (!ENABLE_FREE) assume (!in_cfg.en);
  end

  // --------------------------------------------------------------------------
  // Reference delay line
  // --------------------------------------------------------------------------
  // Stage s of a line holds the word that entered s + 1 clocks ago. The
  // clock count restarts with every reset, so a word is compared only if it
  // entered after the last reset ended.
  logic        [    AGE_W-1:0]           ref_count_q;
  logic        [LAT_PILOT-1:0]           ref_en_q;
  side_t       [LAT_PILOT-1:0]           ref_side_q;
  cpx_t        [LAT_PILOT-1:0][SYMS-1:0] ref_x_q;
  cpx_t        [LAT_PILOT-1:0][SYMS-1:0] ref_y_q;
  theta_t      [LAT_PILOT-1:0][SYMS-1:0] ref_phase_q;
  logic                                  ref_live;
  logic                                  ref_enabled_q;
  pilot_info_t [          1:0]           info_off;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count_q   <= '0;
      ref_enabled_q <= 1'b0;
    end else begin
      if (ref_count_q < AGE_W'(LAT_PILOT)) ref_count_q <= ref_count_q + 1'b1;
      if (in_cfg.en) ref_enabled_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    ref_en_q    <= {ref_en_q[LAT_PILOT-2:0], in_cfg.en};
    ref_side_q  <= {ref_side_q[LAT_PILOT-2:0], in_side};
    ref_x_q     <= {ref_x_q[LAT_PILOT-2:0], dut_x};
    ref_y_q     <= {ref_y_q[LAT_PILOT-2:0], dut_y};
    ref_phase_q <= {ref_phase_q[LAT_PILOT-2:0], dut_phase};
  end

  assign ref_live = (ref_count_q == AGE_W'(LAT_PILOT));

  always_comb begin
    info_off = '0;
    for (int p = 0; p < 2; p++) info_off[p].change = out_info[p].change;
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!initial_q && rst_n) begin
      // Nothing leaves valid or described within LAT_PILOT clocks of a reset
      if (!ref_live) begin
        assert (!out_side.valid);
        assert (out_info == '0);
      end

      if (ref_live) begin
        // Sideband delayed by exactly LAT_PILOT clocks
        assert (out_side == ref_side_q[LAT_PILOT-1]);

        // A disabled word leaves exactly as it entered, described as OFF
        if (!ref_en_q[LAT_PILOT-1]) begin
          assert (out_x == ref_x_q[LAT_PILOT-1]);
          assert (out_y == ref_y_q[LAT_PILOT-1]);
          assert (out_phase[0] == ref_phase_q[LAT_PILOT-1]);
          assert (out_phase[1] == ref_phase_q[LAT_PILOT-1]);
          assert (out_info == info_off);
        end

        // With no word enabled since the reset, no description at all
        if (!ref_enabled_q) assert (out_info == '0);

        // A disabled word behind enabled ones, and a valid disabled word
        cover (!ref_en_q[LAT_PILOT-1] && ref_en_q[LAT_PILOT-2] && ref_enabled_q);
        cover (!ref_en_q[LAT_PILOT-1] && out_side.valid);
      end
    end
  end

endmodule
