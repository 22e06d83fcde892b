// ============================================================================
// bmj_apb_regs_shadow.sv
// Channel shadow configuration set and its write rules
// ============================================================================

module bmj_apb_regs_shadow
  import bmj_apb_regs_pkg::*;
#(
    parameter int LOG2_POINTS = 10
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_write,
    input  logic             [ 7:0] in_offset,
    input  logic             [31:0] in_merged,
    output bmj_pkg::ch_cfg_t        out_cfg
);

  import bmj_pkg::CD_EDGE_W;
  import bmj_pkg::DBP_XI_W;
  import bmj_pkg::PILOT_SEQ_W;
  import bmj_pkg::ch_cfg_t;
  import bmj_pkg::cfg_reset;
  import bmj_pkg::mod_e;
  import bmj_pkg::eq_mode_e;

  localparam int DATA_W = 32;
  localparam int SEQ_INDEX_W = $clog2(2 * PILOT_SEQ_W / DATA_W);

  localparam ch_cfg_t CFG_RESET = cfg_reset(LOG2_POINTS);

  // Pilot spacing codes and the largest half-window of each
  localparam logic [1:0] SPACING_P16 = 2'd0;
  localparam logic [1:0] SPACING_P32 = 2'd1;
  localparam logic [1:0] SPACING_P64 = 2'd2;
  localparam logic [1:0] SPACING_P64_ALIAS = 2'd3;
  localparam logic [2:0] HALF_WINDOW_MAX_P16 = 3'd7;
  localparam logic [2:0] HALF_WINDOW_MAX_P32 = 3'd3;
  localparam logic [2:0] HALF_WINDOW_MAX_P64 = 3'd1;

  ch_cfg_t                     shadow_cfg_q;
  ch_cfg_t                     shadow_cfg_next;
  logic                        shadow_write;
  logic    [              1:0] pilot_spacing_write;
  logic    [              2:0] pilot_half_window_max;
  logic    [              2:0] pilot_half_window_write;
  logic    [  SEQ_INDEX_W-1:0] pilot_seq_index;
  logic    [2*PILOT_SEQ_W-1:0] pilot_seq_image;
  logic    [2*PILOT_SEQ_W-1:0] pilot_seq_next;

  // ----------------------------------------------------------------------------
  // Pilot sequence words, X0 to X3 then Y0 to Y3
  // ----------------------------------------------------------------------------
  assign pilot_seq_index = SEQ_INDEX_W'((in_offset - OFS_PILOT_SEQ_X0) >> 2);
  assign pilot_seq_image = {shadow_cfg_q.pilot.seq_y, shadow_cfg_q.pilot.seq_x};

  always_comb begin
    pilot_seq_next = pilot_seq_image;
    pilot_seq_next[DATA_W*pilot_seq_index+:DATA_W] = in_merged;
  end

  // ----------------------------------------------------------------------------
  // Pilot spacing and half-window rules
  // ----------------------------------------------------------------------------
  // The clamp follows the spacing that the write leaves, so a write of the
  // spacing byte alone can lower the stored half-window
  assign pilot_spacing_write = (in_merged[5:4] == SPACING_P64_ALIAS) ? SPACING_P64 : in_merged[5:4];

  always_comb begin
    case (pilot_spacing_write)
      SPACING_P16: pilot_half_window_max = HALF_WINDOW_MAX_P16;
      SPACING_P32: pilot_half_window_max = HALF_WINDOW_MAX_P32;
      default:     pilot_half_window_max = HALF_WINDOW_MAX_P64;
    endcase
  end

  assign pilot_half_window_write = (in_merged[14:12] > pilot_half_window_max)
      ? pilot_half_window_max : in_merged[14:12];

  // ----------------------------------------------------------------------------
  // Shadow set
  // ----------------------------------------------------------------------------
  always_comb begin
    shadow_cfg_next = shadow_cfg_q;
    shadow_write    = in_write;
    case (in_offset)
      OFS_MODE:        shadow_cfg_next.modulation = mod_e'(in_merged[0]);
      OFS_DESKEW: begin
        shadow_cfg_next.deskew[0] = in_merged[6:0];
        shadow_cfg_next.deskew[1] = in_merged[14:8];
        shadow_cfg_next.deskew[2] = in_merged[22:16];
        shadow_cfg_next.deskew[3] = in_merged[30:24];
      end
      OFS_ADC_LOOP: begin
        shadow_cfg_next.dc_shift   = in_merged[3:0];
        shadow_cfg_next.gain_shift = in_merged[7:4];
        shadow_cfg_next.iq_shift   = in_merged[11:8];
        shadow_cfg_next.dc_en      = in_merged[16];
        shadow_cfg_next.gain_en    = in_merged[17];
        shadow_cfg_next.iq_en      = in_merged[18];
      end
      OFS_GAIN_TARGET: shadow_cfg_next.gain_target = in_merged[15:0];
      OFS_FFT_SCALE: begin
        shadow_cfg_next.fft_shift  = in_merged[9:0];
        shadow_cfg_next.ifft_shift = in_merged[25:16];
      end
      OFS_TED_CTRL: begin
        shadow_cfg_next.ted_window   = in_merged[7:0];
        shadow_cfg_next.ted_avg_log2 = in_merged[11:8];
        shadow_cfg_next.ted_kp_shift = in_merged[15:12];
        shadow_cfg_next.ted_ki_shift = in_merged[19:16];
        shadow_cfg_next.ted_ff_en    = in_merged[24];
        shadow_cfg_next.ted_loop_en  = in_merged[25];
      end
      OFS_FARROW_CTRL: begin
        shadow_cfg_next.farrow_force_mu = in_merged[11:0];
        shadow_cfg_next.farrow_force_en = in_merged[16];
      end
      OFS_MIMO_CTRL: begin
        shadow_cfg_next.mimo_force_mode = eq_mode_e'(in_merged[1:0]);
        shadow_cfg_next.mimo_force_en   = in_merged[4];
        shadow_cfg_next.mimo_freeze     = in_merged[5];
        shadow_cfg_next.mimo_mu_cma     = in_merged[11:8];
        shadow_cfg_next.mimo_mu_rde     = in_merged[15:12];
        shadow_cfg_next.mimo_mu_dd      = in_merged[19:16];
      end
      OFS_MIMO_UPDATES: begin
        shadow_cfg_next.mimo_cma_updates = in_merged[15:0];
        shadow_cfg_next.mimo_rde_updates = in_merged[31:16];
      end
      OFS_FOE_CTRL: begin
        shadow_cfg_next.foe_avg_log2    = in_merged[3:0];
        shadow_cfg_next.foe_en          = in_merged[8];
        shadow_cfg_next.foe_ring_select = in_merged[12];
      end
      OFS_BPS_CTRL: begin
        shadow_cfg_next.bps_half_window    = in_merged[3:0];
        shadow_cfg_next.bps_slip_threshold = in_merged[15:8];
      end
      OFS_FEC_SCALE:   shadow_cfg_next.fec_scale = in_merged[15:0];
      OFS_CD_BAND:     shadow_cfg_next.cd_edge = in_merged[CD_EDGE_W-1:0];
      OFS_DBP_CTRL:    shadow_cfg_next.dbp.en = in_merged[0];
      OFS_DBP_XI:      shadow_cfg_next.dbp.xi = in_merged[DBP_XI_W-1:0];
      OFS_DBP_TAP01: begin
        shadow_cfg_next.dbp.taps[0] = in_merged[15:0];
        shadow_cfg_next.dbp.taps[1] = in_merged[31:16];
      end
      OFS_DBP_TAP23: begin
        shadow_cfg_next.dbp.taps[2] = in_merged[15:0];
        shadow_cfg_next.dbp.taps[3] = in_merged[31:16];
      end
      OFS_DBP_TAP45: begin
        shadow_cfg_next.dbp.taps[4] = in_merged[15:0];
        shadow_cfg_next.dbp.taps[5] = in_merged[31:16];
      end
      OFS_DBP_TAP67: begin
        shadow_cfg_next.dbp.taps[6] = in_merged[15:0];
        shadow_cfg_next.dbp.taps[7] = in_merged[31:16];
      end
      OFS_DBP_TAP8:    shadow_cfg_next.dbp.taps[8] = in_merged[15:0];
      OFS_PILOT_CTRL: begin
        shadow_cfg_next.pilot.en          = in_merged[0];
        shadow_cfg_next.pilot.spacing     = pilot_spacing_write;
        shadow_cfg_next.pilot.dwell       = in_merged[10:8];
        shadow_cfg_next.pilot.half_window = pilot_half_window_write;
        shadow_cfg_next.pilot.threshold   = in_merged[19:16];
      end
      OFS_CMA_RADIUS:  shadow_cfg_next.mimo_cma_radius = in_merged[15:0];
      OFS_PILOT_SEQ_X0, OFS_PILOT_SEQ_X1, OFS_PILOT_SEQ_X2, OFS_PILOT_SEQ_X3,
      OFS_PILOT_SEQ_Y0, OFS_PILOT_SEQ_Y1, OFS_PILOT_SEQ_Y2, OFS_PILOT_SEQ_Y3: begin
        shadow_cfg_next.pilot.seq_y = pilot_seq_next[2*PILOT_SEQ_W-1:PILOT_SEQ_W];
        shadow_cfg_next.pilot.seq_x = pilot_seq_next[PILOT_SEQ_W-1:0];
      end
      default:         shadow_write = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_cfg_q <= CFG_RESET;
    end else if (shadow_write) begin
      shadow_cfg_q <= shadow_cfg_next;
    end
  end

  assign out_cfg = shadow_cfg_q;

endmodule
