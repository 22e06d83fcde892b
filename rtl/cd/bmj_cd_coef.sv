// ============================================================================
// bmj_cd_coef.sv
// Dispersion coefficient generator for the shadow bank
// ============================================================================

module bmj_cd_coef
  import bmj_pkg::*;
  import bmj_cd_pkg::*;
#(
    parameter int POINTS   = 1024,
    parameter int DISP_MAX = 50000
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_apply,
    input  logic signed [   DISP_W-1:0] in_disp,
    input  logic        [CD_EDGE_W-1:0] in_edge,
    output bank_wr_t                    out_bank,
    output logic                        out_ready,
    input  logic                        in_taken,
    output logic                        out_busy
);

  localparam int LOG2N = $clog2(POINTS);
  localparam int BANK_SIZE = POINTS / 2 + 1;
  localparam int STEPS = (BANK_SIZE + GEN_LANES - 1) / GEN_LANES;
  localparam int SHIFT = beta_shift(LOG2N);
  localparam int LANE_LOG2 = $clog2(GEN_LANES);
  localparam int STEP_LAST = STEPS - 1;
  localparam int ROUND_BIT = PHASE_FRAC - TABLE_BITS - 1;
  localparam int EDGE_SHIFT = LOG2N_MAX - LOG2N;

  localparam logic signed [DISP_W-1:0] DISP_HIGH = DISP_W'(DISP_MAX);
  localparam logic signed [DISP_W-1:0] DISP_LOW = -DISP_W'(DISP_MAX);
  localparam logic [CD_EDGE_W-1:0] EDGE_FLOOR = CD_EDGE_W'(EDGE_LOW);
  localparam logic [CD_EDGE_W-1:0] EDGE_CEILING = CD_EDGE_W'(EDGE_HIGH);

  typedef logic [PHASE_FRAC-1:0] acc_t;

  typedef enum logic [1:0] {
    GEN_IDLE = 2'd0,
    GEN_RUN  = 2'd1,
    GEN_WAIT = 2'd2
  } gen_state_e;

  // --------------------------------------------------------------------------
  // APPLY control
  // --------------------------------------------------------------------------
  gen_state_e                  gen_state_q;
  logic                        apply_pending_q;
  logic                        apply_held_q;
  logic signed [   DISP_W-1:0] apply_disp_q;
  logic        [CD_EDGE_W-1:0] apply_edge_q;
  logic                        gen_start;
  logic                        gen_done;
  logic                        apply_hold;
  logic signed [   DISP_W-1:0] start_disp;
  logic signed [   DISP_W-1:0] start_disp_clamped;
  logic        [CD_EDGE_W-1:0] start_edge;
  logic        [CD_EDGE_W-1:0] start_edge_clamped;

  // A reset leaves a start pending with no held value, so the first run
  // after release takes in_disp and in_edge as they stand.
  always_comb begin
    gen_start  = 1'b0;
    apply_hold = 1'b0;
    unique case (gen_state_q)
      GEN_IDLE: gen_start = in_apply || apply_pending_q;
      GEN_RUN:  gen_start = in_apply;
      GEN_WAIT: begin
        gen_start  = in_taken && (in_apply || apply_pending_q);
        apply_hold = in_apply && !in_taken;
      end
      default:  gen_start = 1'b0;
    endcase
  end

  always_comb begin
    start_disp = in_disp;
    start_edge = in_edge;
    if (!in_apply && apply_held_q) begin
      start_disp = apply_disp_q;
      start_edge = apply_edge_q;
    end

    start_disp_clamped = start_disp;
    if (start_disp > DISP_HIGH) begin
      start_disp_clamped = DISP_HIGH;
    end else if (start_disp < DISP_LOW) begin
      start_disp_clamped = DISP_LOW;
    end

    start_edge_clamped = start_edge;
    if (start_edge > EDGE_CEILING) begin
      start_edge_clamped = EDGE_CEILING;
    end else if (start_edge < EDGE_FLOOR) begin
      start_edge_clamped = EDGE_FLOOR;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_state_q     <= GEN_IDLE;
      apply_pending_q <= 1'b1;
      apply_held_q    <= 1'b0;
    end else begin
      if (gen_start) begin
        gen_state_q <= GEN_RUN;
      end else if (gen_state_q == GEN_RUN && gen_done) begin
        gen_state_q <= GEN_WAIT;
      end else if (gen_state_q == GEN_WAIT && in_taken) begin
        gen_state_q <= GEN_IDLE;
      end

      if (gen_start) begin
        apply_pending_q <= 1'b0;
        apply_held_q    <= 1'b0;
      end else if (apply_hold) begin
        apply_pending_q <= 1'b1;
        apply_held_q    <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (apply_hold) begin
      apply_disp_q <= in_disp;
      apply_edge_q <= in_edge;
    end
  end

  assign out_ready = (gen_state_q == GEN_WAIT);
  assign out_busy  = (gen_state_q != GEN_IDLE) || apply_pending_q;

  // --------------------------------------------------------------------------
  // Phase step from dispersion
  // --------------------------------------------------------------------------
  logic                             run_s0;
  logic                             run_s1;
  logic                             run_s2;
  logic                             run_s3;
  logic signed [        DISP_W-1:0] gen_disp_s0;
  logic        [       ENTRY_W-1:0] edge_entry_s0;
  logic        [       ENTRY_W-1:0] edge_end_s1;
  logic signed [BETA_PRODUCT_W-1:0] product_s1;
  acc_t                             beta_s2;
  acc_t        [     GEN_LANES-1:0] phase_init_s3;
  acc_t        [     GEN_LANES-1:0] delta_init_s3;
  acc_t                             second_q;

  // A restart clears every stage flag, so no write of the old run follows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_s0 <= 1'b0;
      run_s1 <= 1'b0;
      run_s2 <= 1'b0;
      run_s3 <= 1'b0;
    end else begin
      run_s0 <= gen_start;
      run_s1 <= run_s0 && !gen_start;
      run_s2 <= run_s1 && !gen_start;
      run_s3 <= run_s2 && !gen_start;
    end
  end

  always_ff @(posedge clk) begin
    if (gen_start) begin
      gen_disp_s0   <= start_disp_clamped;
      edge_entry_s0 <= ENTRY_W'(start_edge_clamped >> EDGE_SHIFT);
    end
  end

  // First entry past the lane step that crosses the edge
  always_ff @(posedge clk) begin
    edge_end_s1 <= edge_entry_s0 + ENTRY_W'(GEN_LANES);
  end

  always_ff @(posedge clk) begin
    product_s1 <= gen_disp_s0 * BETA_SCALE;
  end

  // Round to PHASE_FRAC bits of a turn, kept modulo one turn
  always_ff @(posedge clk) begin
    beta_s2 <= acc_t'((product_s1 + (BETA_PRODUCT_W'(1) <<< (SHIFT - 1))) >>> SHIFT);
  end

  // Lane g starts at bin g with phase beta*g^2 and first difference
  // beta*(G^2 + 2Gg); the second difference is 2*G^2*beta for every lane
  for (genvar g = 0; g < GEN_LANES; g++) begin : g_init
    localparam int PhaseMult = g * g;
    localparam int DeltaMult = GEN_LANES * GEN_LANES + 2 * GEN_LANES * g;

    always_ff @(posedge clk) begin
      phase_init_s3[g] <= acc_t'(beta_s2 * PHASE_FRAC'(PhaseMult));
      delta_init_s3[g] <= acc_t'(beta_s2 * PHASE_FRAC'(DeltaMult));
    end
  end

  always_ff @(posedge clk) begin
    if (run_s2) begin
      second_q <= beta_s2 << (2 * LANE_LOG2 + 1);
    end
  end

  // Past the band edge the phase is beta*(m^2 - 2r^2) with r = m - E. The
  // lane whose step reaches entry E + r takes the start values of lane r,
  // doubled, as corrections, and from then on subtracts the second
  // difference. Lane g always crosses with r = (g - E) mod 8. The edge entry
  // is 32 or more, so these are ready well before the first crossing.
  acc_t [GEN_LANES-1:0] fold_phase_s4;
  acc_t [GEN_LANES-1:0] fold_delta_s4;

  for (genvar g = 0; g < GEN_LANES; g++) begin : g_fold
    logic [LANE_LOG2-1:0] rotate;
    assign rotate = LANE_LOG2'(g) - edge_entry_s0[LANE_LOG2-1:0];

    always_ff @(posedge clk) begin
      fold_phase_s4[g] <= phase_init_s3[rotate] << 1;
      fold_delta_s4[g] <= second_q - (delta_init_s3[rotate] << 1);
    end
  end

  // --------------------------------------------------------------------------
  // Second-order difference accumulators
  // --------------------------------------------------------------------------
  logic                 step_run_q;
  logic [   STEP_W-1:0] step_q;
  logic                 valid_s4;
  logic                 last_s4;
  logic [   STEP_W-1:0] step_s4;
  acc_t [GEN_LANES-1:0] phase_s4;
  acc_t [GEN_LANES-1:0] delta_q;
  logic                 step_end;

  assign step_end = (step_q == STEP_W'(STEP_LAST));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_run_q <= 1'b0;
      step_q     <= '0;
      valid_s4   <= 1'b0;
      last_s4    <= 1'b0;
      step_s4    <= '0;
    end else if (gen_start) begin
      step_run_q <= 1'b0;
      step_q     <= '0;
      valid_s4   <= 1'b0;
      last_s4    <= 1'b0;
    end else if (run_s3) begin
      step_run_q <= (STEP_LAST != 0);
      step_q     <= STEP_W'(1);
      valid_s4   <= 1'b1;
      last_s4    <= (STEP_LAST == 0);
      step_s4    <= '0;
    end else if (step_run_q) begin
      step_run_q <= !step_end;
      step_q     <= step_q + STEP_W'(1);
      valid_s4   <= 1'b1;
      last_s4    <= step_end;
      step_s4    <= step_q;
    end else begin
      valid_s4 <= 1'b0;
      last_s4  <= 1'b0;
    end
  end

  for (genvar g = 0; g < GEN_LANES; g++) begin : g_accumulate
    logic [ENTRY_W-1:0] entry;
    logic               reach;
    logic               past;

    // Entry that this step brings the lane to
    assign entry = ENTRY_W'({step_q, LANE_LOG2'(g)});
    assign reach = (entry >= edge_entry_s0);
    assign past  = (entry >= edge_end_s1);

    always_ff @(posedge clk) begin
      if (run_s3) begin
        phase_s4[g] <= phase_init_s3[g];
        delta_q[g]  <= delta_init_s3[g];
      end else if (step_run_q) begin
        if (!reach) begin
          phase_s4[g] <= phase_s4[g] + delta_q[g];
          delta_q[g]  <= delta_q[g] + second_q;
        end else if (!past) begin
          phase_s4[g] <= phase_s4[g] + delta_q[g] - fold_phase_s4[g];
          delta_q[g]  <= delta_q[g] + fold_delta_s4[g];
        end else begin
          phase_s4[g] <= phase_s4[g] + delta_q[g];
          delta_q[g]  <= delta_q[g] - second_q;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Table address, lookup and quadrant
  // --------------------------------------------------------------------------
  logic                                 valid_s5;
  logic                                 last_s5;
  logic [   STEP_W-1:0]                 step_s5;
  logic [GEN_LANES-1:0][TABLE_BITS-1:0] angle_s5;
  logic                                 valid_s6;
  logic                                 last_s6;
  logic [   STEP_W-1:0]                 step_s6;
  logic [GEN_LANES-1:0][           1:0] quadrant_s6;
  logic [GEN_LANES-1:0][   TABLE_W-1:0] cos_s6;
  logic [GEN_LANES-1:0][   TABLE_W-1:0] sin_s6;
  logic                                 valid_s7;
  logic                                 last_s7;
  logic [   STEP_W-1:0]                 step_s7;
  cpx_t [GEN_LANES-1:0]                 coef_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
      last_s5  <= 1'b0;
      valid_s6 <= 1'b0;
      last_s6  <= 1'b0;
      valid_s7 <= 1'b0;
      last_s7  <= 1'b0;
    end else if (gen_start) begin
      valid_s5 <= 1'b0;
      last_s5  <= 1'b0;
      valid_s6 <= 1'b0;
      last_s6  <= 1'b0;
      valid_s7 <= 1'b0;
      last_s7  <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
      last_s5  <= last_s4;
      valid_s6 <= valid_s5;
      last_s6  <= last_s5;
      valid_s7 <= valid_s6;
      last_s7  <= last_s6;
    end
  end

  always_ff @(posedge clk) begin
    step_s5 <= step_s4;
    step_s6 <= step_s5;
    step_s7 <= step_s6;
  end

  for (genvar g = 0; g < GEN_LANES; g++) begin : g_lookup
    logic [TABLE_W-1:0] rom_cos;
    logic [TABLE_W-1:0] rom_sin;
    logic signed [SAMPLE_W-1:0] cos_signed;
    logic signed [SAMPLE_W-1:0] sin_signed;

    // Round half up to TABLE_BITS, wrapping at one turn
    always_ff @(posedge clk) begin
      angle_s5[g] <= phase_s4[g][PHASE_FRAC-1-:TABLE_BITS] + TABLE_BITS'(phase_s4[g][ROUND_BIT]);
    end

    bmj_sincos_rom u_rom (
        .in_address(angle_s5[g][QUARTER_W-1:0]),
        .out_cos   (rom_cos),
        .out_sin   (rom_sin)
    );

    always_ff @(posedge clk) begin
      quadrant_s6[g] <= angle_s5[g][TABLE_BITS-1-:2];
      cos_s6[g]      <= rom_cos;
      sin_s6[g]      <= rom_sin;
    end

    // exp(-j*2*pi*(q/4 + a)) = (-j)^q * (cos a - j sin a)
    assign cos_signed = SAMPLE_W'(cos_s6[g]);
    assign sin_signed = SAMPLE_W'(sin_s6[g]);

    always_ff @(posedge clk) begin
      case (quadrant_s6[g])
        2'd0: coef_s7[g] <= '{re: cos_signed, im: -sin_signed};
        2'd1: coef_s7[g] <= '{re: -sin_signed, im: -cos_signed};
        2'd2: coef_s7[g] <= '{re: -cos_signed, im: sin_signed};
        default: coef_s7[g] <= '{re: sin_signed, im: cos_signed};
      endcase
    end
  end

  assign gen_done = valid_s7 && last_s7;

  // --------------------------------------------------------------------------
  // Bank write port
  // --------------------------------------------------------------------------
  always_comb begin
    out_bank.valid = valid_s7;
    out_bank.step  = step_s7;
    out_bank.data  = coef_s7;
    out_bank.disp  = gen_disp_s0;
  end

endmodule
