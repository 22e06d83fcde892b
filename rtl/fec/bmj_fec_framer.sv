// ============================================================================
// bmj_fec_framer.sv
// Soft-symbol scaling, rounding and saturation to 8 bits
// ============================================================================

module bmj_fec_framer
  import bmj_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // The unit reads only its own fields of the configuration
    input  ch_cfg_t                     cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  cpx_t        [     SYMS-1:0] in_x,
    input  cpx_t        [     SYMS-1:0] in_y,
    // verilator lint_off UNUSEDSIGNAL
    // Only the valid mark of the sideband leaves as frame valid
    input  side_t                       in_side,
    // verilator lint_on UNUSEDSIGNAL
    input  pilot_info_t [          1:0] in_pilot_info,
    output soft_t       [     SYMS-1:0] out_x,
    output soft_t       [     SYMS-1:0] out_y,
    output logic                        out_frame_valid,
    output logic        [SAT_CNT_W-1:0] out_sats,
    output logic        [     SYMS-1:0] out_pilot_x,
    output logic        [     SYMS-1:0] out_pilot_y,
    output logic        [     SYMS-1:0] out_pilot_start_x,
    output logic        [     SYMS-1:0] out_pilot_start_y,
    output pilot_info_t [          1:0] out_pilot_info
);

  localparam int COMPONENTS = 4 * SYMS;
  localparam int SCALE_W = 16;
  localparam int PROD_W = SAMPLE_W + SCALE_W + 1;
  localparam int FRAC_W = 12;
  localparam int ROUNDED_W = PROD_W - FRAC_W;
  localparam int GROUP = 16;
  localparam int GROUPS = COMPONENTS / GROUP;
  localparam int GROUP_W = $clog2(GROUP) + 1;

  // A product saturates when it rounds outside the soft range
  localparam logic signed [PROD_W-1:0] ROUND_HALF = PROD_W'(1) <<< (FRAC_W - 1);
  localparam logic signed [PROD_W-1:0] SOFT_LIMIT = PROD_W'(1) <<< (FRAC_W + SOFT_W - 1);
  localparam logic signed [PROD_W-1:0] PROD_HIGH = SOFT_LIMIT - ROUND_HALF;
  localparam logic signed [PROD_W-1:0] PROD_LOW = -SOFT_LIMIT - ROUND_HALF;
  localparam logic signed [SOFT_W-1:0] SOFT_MAX = {1'b0, {(SOFT_W - 1) {1'b1}}};
  localparam logic signed [SOFT_W-1:0] SOFT_MIN = {1'b1, {(SOFT_W - 1) {1'b0}}};

  // --------------------------------------------------------------------------
  // Products
  // --------------------------------------------------------------------------
  // Components in the order x re, x im, y re, y im of each symbol
  logic signed [SAMPLE_W-1:0] component [COMPONENTS];
  logic signed [  PROD_W-1:0] product_s1[COMPONENTS];
  logic                       valid_s1;
  logic                       valid_s2;

  always_comb begin
    for (int i = 0; i < SYMS; i++) begin
      component[4*i]   = in_x[i].re;
      component[4*i+1] = in_x[i].im;
      component[4*i+2] = in_y[i].re;
      component[4*i+3] = in_y[i].im;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < COMPONENTS; c++) begin
      product_s1[c] <= PROD_W'(component[c]) * $signed({1'b0, cfg.fec_scale});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1        <= 1'b0;
      valid_s2        <= 1'b0;
      out_frame_valid <= 1'b0;
    end else begin
      valid_s1        <= in_side.valid;
      valid_s2        <= valid_s1;
      out_frame_valid <= valid_s2;
    end
  end

  // --------------------------------------------------------------------------
  // Rounding and saturation
  // --------------------------------------------------------------------------
  logic signed [    SOFT_W-1:0] soft_s2      [COMPONENTS];
  logic        [COMPONENTS-1:0] saturated;
  logic        [   GROUP_W-1:0] group_sats_s2[    GROUPS];

  always_comb begin
    for (int c = 0; c < COMPONENTS; c++) begin
      saturated[c] = valid_s1 && ((product_s1[c] >= PROD_HIGH) || (product_s1[c] < PROD_LOW));
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < COMPONENTS; c++) begin
      if (product_s1[c] >= PROD_HIGH) begin
        soft_s2[c] <= SOFT_MAX;
      end else if (product_s1[c] < PROD_LOW) begin
        soft_s2[c] <= SOFT_MIN;
      end else begin
        soft_s2[c] <= SOFT_W'(ROUNDED_W'((product_s1[c] + ROUND_HALF) >>> FRAC_W));
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      group_sats_s2[g] <= GROUP_W'($countones(saturated[GROUP*g+:GROUP]));
    end
  end

  // --------------------------------------------------------------------------
  // Output registers
  // --------------------------------------------------------------------------
  logic [SAT_CNT_W-1:0] sats_total;

  always_comb begin
    sats_total = '0;
    for (int g = 0; g < GROUPS; g++) begin
      sats_total = sats_total + SAT_CNT_W'(group_sats_s2[g]);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SYMS; i++) begin
      out_x[i].re <= soft_s2[4*i];
      out_x[i].im <= soft_s2[4*i+1];
      out_y[i].re <= soft_s2[4*i+2];
      out_y[i].im <= soft_s2[4*i+3];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_sats <= '0;
    end else begin
      out_sats <= sats_total;
    end
  end

  // --------------------------------------------------------------------------
  // Pilot masks and sequence starts
  // --------------------------------------------------------------------------
  localparam int SPACING_SHIFT = 4;  // P is 16 << spacing

  pilot_info_t [     1:0] pilot_info_s1;
  pilot_info_t [     1:0] pilot_info_s2;
  logic        [     1:0] locked_s1;
  logic        [SYMS-1:0] pilot_s2      [2];
  logic        [SYMS-1:0] start_s2      [2];
  logic        [SYMS-1:0] pilot_s1      [2];
  logic        [SYMS-1:0] start_s1      [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_info_s1 <= '0;
      locked_s1     <= '0;
    end else begin
      pilot_info_s1 <= in_pilot_info;
      locked_s1 <= {
        in_side.valid && (in_pilot_info[1].state == PILOT_LOCKED),
        in_side.valid && (in_pilot_info[0].state == PILOT_LOCKED)
      };
    end
  end

  // Symbol i is a pilot when i mod P is the position
  function automatic logic is_pilot(logic [1:0] spacing, logic [PILOT_IDX_W-1:0] position,
                                    logic [PILOT_IDX_W-1:0] symbol);
    logic [PILOT_IDX_W-1:0] spacing_mask;
    spacing_mask = PILOT_IDX_W'((PILOT_IDX_W + 2)'(1) << (SPACING_SHIFT + int'(spacing))) - 1'b1;
    return (symbol & spacing_mask) == position;
  endfunction

  // Pilot (i - position) / P of the word carries sequence symbol index plus
  // that count, modulo 64
  function automatic logic is_start(logic [1:0] spacing, logic [PILOT_IDX_W-1:0] position,
                                    logic [PILOT_IDX_W-1:0] index, logic [PILOT_IDX_W-1:0] symbol);
    logic [PILOT_IDX_W-1:0] pilot;
    pilot = (symbol - position) >> (SPACING_SHIFT + int'(spacing));
    return PILOT_IDX_W'(index + pilot) == '0;
  endfunction

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < SYMS; i++) begin
        pilot_s1[p][i] = locked_s1[p] &&
            is_pilot(pilot_info_s1[p].spacing, pilot_info_s1[p].position, PILOT_IDX_W'(i));
        start_s1[p][i] = pilot_s1[p][i] && is_start(
          pilot_info_s1[p].spacing,
          pilot_info_s1[p].position,
          pilot_info_s1[p].index,
          PILOT_IDX_W'(i)
        );
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_info_s2     <= '0;
      pilot_s2          <= '{default: '0};
      start_s2          <= '{default: '0};
      out_pilot_info    <= '0;
      out_pilot_x       <= '0;
      out_pilot_y       <= '0;
      out_pilot_start_x <= '0;
      out_pilot_start_y <= '0;
    end else begin
      pilot_info_s2     <= pilot_info_s1;
      pilot_s2          <= pilot_s1;
      start_s2          <= start_s1;
      out_pilot_info    <= pilot_info_s2;
      out_pilot_x       <= pilot_s2[0];
      out_pilot_y       <= pilot_s2[1];
      out_pilot_start_x <= start_s2[0];
      out_pilot_start_y <= start_s2[1];
    end
  end

endmodule
