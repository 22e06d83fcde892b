// ============================================================================
// bmj_apb_regs_page.sv
// Channel register page, shadow and active sets
// ============================================================================

module bmj_apb_regs_page
  import bmj_apb_regs_pkg::*;
#(
    parameter int LOG2_POINTS = 10,
    parameter int DISP_MAX    = 50000
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Access
    input  logic                                    in_select,
    input  logic                                    in_access,
    input  logic                                    in_complete,
    input  logic                                    in_write,
    input  logic              [                7:0] in_offset,
    input  logic              [               31:0] in_wdata,
    input  logic              [                3:0] in_strb,
    output logic              [               31:0] out_rdata,
    output logic                                    out_error,
    output logic                                    out_hold,
    // Channel
    input  logic                                    in_channel_reset,
    input  logic                                    in_boundary,
    input  bmj_pkg::ch_evt_t                        in_evt,
    input  bmj_pkg::ch_stat_t                       in_stat,
    output logic                                    out_soft_reset,
    output bmj_pkg::ch_cfg_t                        out_cfg,
    output logic                                    out_apply,
    output logic signed       [bmj_pkg::DISP_W-1:0] out_disp,
    output logic                                    out_mimo_reinit,
    output logic                                    out_sweep_start,
    output logic              [                7:0] out_irq_event,
    output logic              [                7:0] out_irq2_event
);

  import bmj_pkg::DISP_W;
  import bmj_pkg::CD_EDGE_W;
  import bmj_pkg::PHASE_W;
  import bmj_pkg::SYNTH_W;
  import bmj_pkg::CNT_W;
  import bmj_pkg::SAT_CNT_W;
  import bmj_pkg::DBP_XI_W;
  import bmj_pkg::DBP_TAP_W;
  import bmj_pkg::PILOT_SEQ_W;
  import bmj_pkg::ch_cfg_t;
  import bmj_pkg::cfg_reset;

  localparam int DATA_W = 32;
  localparam int STRB_W = DATA_W / 8;
  localparam int NUM_COUNTERS = 10;
  localparam int COUNT_INDEX_W = 3;
  localparam int INC_W = SAT_CNT_W;
  localparam int SEQ_INDEX_W = $clog2(2 * PILOT_SEQ_W / DATA_W);
  localparam int IRQ_EVENTS = 8;

  localparam ch_cfg_t CFG_RESET = cfg_reset(LOG2_POINTS);

  localparam logic signed [DISP_W-1:0] DISP_HIGH = DISP_W'(DISP_MAX);
  localparam logic signed [DISP_W-1:0] DISP_LOW = DISP_W'(-DISP_MAX);

  // Command bits
  localparam int CMD_APPLY = 0;
  localparam int CMD_COMMIT = 1;
  localparam int CMD_SNAPSHOT = 2;
  localparam int CMD_CLEAR = 3;
  localparam int CMD_MIMO_REINIT = 4;
  localparam int CMD_SWEEP_START = 5;
  localparam int CMD_W = 6;

  // Estimator status bits
  localparam int EST_BUSY = 0;
  localparam int EST_START_ERROR = 1;
  localparam int EST_FFT_OVF = 2;
  localparam int EST_IFFT_OVF = 3;
  localparam int EST_FREQ_W = 16;

  // Counter order follows the snapshot offsets
  localparam int CNT_BANK_SWAPS = 0;
  localparam int CNT_FFT_OVF = 1;
  localparam int CNT_IFFT_OVF = 2;
  localparam int CNT_FARROW_CLAMPS = 3;
  localparam int CNT_WORDS_INVALID = 4;
  localparam int CNT_CYCLE_SLIPS = 5;
  localparam int CNT_FEC_SATS = 6;
  localparam int CNT_DBP_SATS = 7;
  localparam int CNT_PILOT_ERRORS = 8;
  localparam int CNT_LOCK_LOSSES = 9;

  // ----------------------------------------------------------------------------
  // State
  // ----------------------------------------------------------------------------
  logic                                       ctrl_reset_soft_q;
  logic signed [       DISP_W-1:0]            disp_value_q;
  ch_cfg_t                                    shadow_cfg_q;
  ch_cfg_t                                    pending_cfg_q;
  logic                                       pending_valid_q;
  ch_cfg_t                                    active_cfg_q;
  logic                                       cmd_apply_q;
  logic                                       cmd_reinit_q;
  logic                                       cmd_sweep_q;
  logic                                       est_error_q;
  logic                                       est_error_set;
  logic                                       est_error_clear;
  logic        [       DATA_W-1:0]            est_status_image;
  logic signed [       DISP_W-1:0]            apply_disp_q;

  logic        [       DATA_W-1:0]            reg_image;
  logic        [       DATA_W-1:0]            reg_merged;
  logic                                       reg_mapped;
  logic                                       reg_read_only;
  logic                                       reg_status;
  logic                                       reg_command;
  logic                                       reg_error;
  logic                                       reg_write;

  logic        [        CMD_W-1:0]            cmd_bits;
  logic                                       cmd_issue;
  logic                                       cmd_commit;
  logic                                       pending_apply;
  logic signed [       DISP_W-1:0]            disp_clamped;
  logic        [  SEQ_INDEX_W-1:0]            pilot_seq_index;
  logic        [2*PILOT_SEQ_W-1:0]            pilot_seq_image;

  logic        [ NUM_COUNTERS-1:0][INC_W-1:0] evt_count_increment;
  logic        [ NUM_COUNTERS-1:0][CNT_W-1:0] count_snapshot;
  logic                                       cmd_snapshot;
  logic                                       cmd_clear;

  // ----------------------------------------------------------------------------
  // Read image and decode
  // ----------------------------------------------------------------------------
  always_comb begin
    reg_image     = '0;
    reg_mapped    = 1'b1;
    reg_read_only = 1'b0;
    reg_status    = 1'b0;
    reg_command   = 1'b0;
    case (in_offset)
      OFS_CTRL: reg_image[0] = ctrl_reset_soft_q;
      OFS_CMD: reg_command = 1'b1;
      OFS_DISP: reg_image = {{(DATA_W - DISP_W) {disp_value_q[DISP_W-1]}}, disp_value_q};
      OFS_MODE: reg_image[0] = shadow_cfg_q.modulation;
      OFS_DESKEW:
      reg_image = {
        1'b0,
        shadow_cfg_q.deskew[3],
        1'b0,
        shadow_cfg_q.deskew[2],
        1'b0,
        shadow_cfg_q.deskew[1],
        1'b0,
        shadow_cfg_q.deskew[0]
      };
      OFS_ADC_LOOP:
      reg_image = {
        13'd0,
        shadow_cfg_q.iq_en,
        shadow_cfg_q.gain_en,
        shadow_cfg_q.dc_en,
        4'd0,
        shadow_cfg_q.iq_shift,
        shadow_cfg_q.gain_shift,
        shadow_cfg_q.dc_shift
      };
      OFS_GAIN_TARGET: reg_image = {16'd0, shadow_cfg_q.gain_target};
      OFS_FFT_SCALE: reg_image = {6'd0, shadow_cfg_q.ifft_shift, 6'd0, shadow_cfg_q.fft_shift};
      OFS_TED_CTRL:
      reg_image = {
        6'd0,
        shadow_cfg_q.ted_loop_en,
        shadow_cfg_q.ted_ff_en,
        4'd0,
        shadow_cfg_q.ted_ki_shift,
        shadow_cfg_q.ted_kp_shift,
        shadow_cfg_q.ted_avg_log2,
        shadow_cfg_q.ted_window
      };
      OFS_FARROW_CTRL:
      reg_image = {15'd0, shadow_cfg_q.farrow_force_en, 4'd0, shadow_cfg_q.farrow_force_mu};
      OFS_MIMO_CTRL:
      reg_image = {
        12'd0,
        shadow_cfg_q.mimo_mu_dd,
        shadow_cfg_q.mimo_mu_rde,
        shadow_cfg_q.mimo_mu_cma,
        2'd0,
        shadow_cfg_q.mimo_freeze,
        shadow_cfg_q.mimo_force_en,
        2'd0,
        shadow_cfg_q.mimo_force_mode
      };
      OFS_MIMO_UPDATES: reg_image = {shadow_cfg_q.mimo_rde_updates, shadow_cfg_q.mimo_cma_updates};
      OFS_FOE_CTRL:
      reg_image = {
        19'd0,
        shadow_cfg_q.foe_ring_select,
        3'd0,
        shadow_cfg_q.foe_en,
        4'd0,
        shadow_cfg_q.foe_avg_log2
      };
      OFS_BPS_CTRL:
      reg_image = {16'd0, shadow_cfg_q.bps_slip_threshold, 4'd0, shadow_cfg_q.bps_half_window};
      OFS_FEC_SCALE: reg_image = {16'd0, shadow_cfg_q.fec_scale};
      OFS_CD_BAND: reg_image = {{(DATA_W - CD_EDGE_W) {1'b0}}, shadow_cfg_q.cd_edge};
      OFS_DBP_CTRL: reg_image[0] = shadow_cfg_q.dbp.en;
      OFS_DBP_XI:
      reg_image = {{(DATA_W - DBP_XI_W) {shadow_cfg_q.dbp.xi[DBP_XI_W-1]}}, shadow_cfg_q.dbp.xi};
      OFS_DBP_TAP01: reg_image = {shadow_cfg_q.dbp.taps[1], shadow_cfg_q.dbp.taps[0]};
      OFS_DBP_TAP23: reg_image = {shadow_cfg_q.dbp.taps[3], shadow_cfg_q.dbp.taps[2]};
      OFS_DBP_TAP45: reg_image = {shadow_cfg_q.dbp.taps[5], shadow_cfg_q.dbp.taps[4]};
      OFS_DBP_TAP67: reg_image = {shadow_cfg_q.dbp.taps[7], shadow_cfg_q.dbp.taps[6]};
      OFS_DBP_TAP8: reg_image = {{(DATA_W - DBP_TAP_W) {1'b0}}, shadow_cfg_q.dbp.taps[8]};
      OFS_PILOT_CTRL:
      reg_image = {
        12'd0,
        shadow_cfg_q.pilot.threshold,
        1'b0,
        shadow_cfg_q.pilot.half_window,
        1'b0,
        shadow_cfg_q.pilot.dwell,
        2'd0,
        shadow_cfg_q.pilot.spacing,
        3'd0,
        shadow_cfg_q.pilot.en
      };
      OFS_CMA_RADIUS: reg_image = {16'd0, shadow_cfg_q.mimo_cma_radius};
      OFS_PILOT_SEQ_X0, OFS_PILOT_SEQ_X1, OFS_PILOT_SEQ_X2, OFS_PILOT_SEQ_X3,
      OFS_PILOT_SEQ_Y0, OFS_PILOT_SEQ_Y1, OFS_PILOT_SEQ_Y2, OFS_PILOT_SEQ_Y3:
      reg_image = pilot_seq_image[DATA_W*pilot_seq_index+:DATA_W];
      OFS_STATUS: begin
        reg_image = {
          26'd0, in_stat.mimo_mode, 1'b0, pending_valid_q, in_stat.apply_busy, in_stat.bank_valid
        };
        reg_read_only = 1'b1;
        reg_status = 1'b1;
      end
      OFS_DISP_ACTIVE: begin
        reg_image = {{(DATA_W - DISP_W) {in_stat.disp_active[DISP_W-1]}}, in_stat.disp_active};
        reg_read_only = 1'b1;
        reg_status = 1'b1;
      end
      OFS_TED_TAU: begin
        reg_image = {{(DATA_W - PHASE_W) {in_stat.ted_tau[PHASE_W-1]}}, in_stat.ted_tau};
        reg_read_only = 1'b1;
        reg_status = 1'b1;
      end
      OFS_SYNTH: begin
        reg_image = {{(DATA_W - SYNTH_W) {1'b0}}, in_stat.synth_word};
        reg_read_only = 1'b1;
        reg_status = 1'b1;
      end
      OFS_FOE_STEP: begin
        reg_image = {{(DATA_W - PHASE_W) {in_stat.foe_step[PHASE_W-1]}}, in_stat.foe_step};
        reg_read_only = 1'b1;
        reg_status = 1'b1;
      end
      OFS_MIMO_COUNT: begin
        reg_image = {16'd0, in_stat.mimo_updates};
        reg_read_only = 1'b1;
        reg_status = 1'b1;
      end
      OFS_EST_STATUS: begin
        reg_image  = est_status_image;
        reg_status = 1'b1;
      end
      OFS_EST_DISP: begin
        reg_image = {{(DATA_W - DISP_W) {in_stat.est_disp[DISP_W-1]}}, in_stat.est_disp};
        reg_read_only = 1'b1;
        reg_status = 1'b1;
      end
      OFS_EST_COST: begin
        reg_image = in_stat.est_cost;
        reg_read_only = 1'b1;
        reg_status = 1'b1;
      end
      OFS_EST_FREQ: begin
        reg_image = {{(DATA_W - EST_FREQ_W) {in_stat.est_freq[EST_FREQ_W-1]}}, in_stat.est_freq};
        reg_read_only = 1'b1;
        reg_status = 1'b1;
      end
      OFS_EST_CYCLES: begin
        reg_image = in_stat.est_cycles;
        reg_read_only = 1'b1;
        reg_status = 1'b1;
      end
      OFS_EST_OVF: begin
        reg_image = {in_stat.est_ifft_ovf, in_stat.est_fft_ovf};
        reg_read_only = 1'b1;
        reg_status = 1'b1;
      end
      OFS_PILOT_STATUS: begin
        reg_image = in_stat.pilot;
        reg_read_only = 1'b1;
        reg_status = 1'b1;
      end
      OFS_BANK_SWAPS, OFS_FFT_OVF, OFS_IFFT_OVF, OFS_FARROW_CLAMPS,
      OFS_WORDS_INVALID, OFS_CYCLE_SLIPS, OFS_FEC_SATS, OFS_DBP_SATS: begin
        reg_image = count_snapshot[in_offset[COUNT_INDEX_W+1:2]];
        reg_read_only = 1'b1;
        reg_status = 1'b1;
      end
      OFS_PILOT_ERRORS: begin
        reg_image = count_snapshot[CNT_PILOT_ERRORS];
        reg_read_only = 1'b1;
        reg_status = 1'b1;
      end
      OFS_LOCK_LOSSES: begin
        reg_image = count_snapshot[CNT_LOCK_LOSSES];
        reg_read_only = 1'b1;
        reg_status = 1'b1;
      end
      default: reg_mapped = 1'b0;
    endcase
  end

  // Status, counters and commands are refused while the channel is in reset
  assign reg_error = !reg_mapped
      || (in_write && reg_read_only)
      || (in_channel_reset && (reg_status || (in_write && reg_command)));

  assign out_error = in_select && reg_error;
  assign out_rdata = in_select ? reg_image : '0;
  assign reg_write = in_select && in_complete && in_write && !reg_error;

  // ----------------------------------------------------------------------------
  // Byte-merged write data
  // ----------------------------------------------------------------------------
  always_comb begin
    for (int b = 0; b < STRB_W; b++) begin
      reg_merged[8*b+:8] = in_strb[b] ? in_wdata[8*b+:8] : reg_image[8*b+:8];
    end
  end

  // ----------------------------------------------------------------------------
  // Shadow set
  // ----------------------------------------------------------------------------
  // Pilot sequence words are X0 to X3 then Y0 to Y3
  assign pilot_seq_index = SEQ_INDEX_W'((in_offset - OFS_PILOT_SEQ_X0) >> 2);
  assign pilot_seq_image = {shadow_cfg_q.pilot.seq_y, shadow_cfg_q.pilot.seq_x};

  bmj_apb_regs_shadow #(
      .LOG2_POINTS(LOG2_POINTS)
  ) u_shadow (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_write (reg_write),
      .in_offset(in_offset),
      .in_merged(reg_merged),
      .out_cfg  (shadow_cfg_q)
  );

  // ----------------------------------------------------------------------------
  // Control and dispersion
  // ----------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_reset_soft_q <= 1'b0;
    end else if (reg_write && (in_offset == OFS_CTRL)) begin
      ctrl_reset_soft_q <= reg_merged[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_value_q <= '0;
    end else if (reg_write && (in_offset == OFS_DISP)) begin
      disp_value_q <= reg_merged[DISP_W-1:0];
    end
  end

  // ----------------------------------------------------------------------------
  // Commands
  // ----------------------------------------------------------------------------
  assign cmd_bits = in_wdata[CMD_W-1:0] & {CMD_W{in_strb[0]}};
  assign cmd_issue = reg_write && reg_command;
  assign cmd_commit = cmd_issue && cmd_bits[CMD_COMMIT];
  assign cmd_snapshot = cmd_issue && cmd_bits[CMD_SNAPSHOT];
  assign cmd_clear = cmd_issue && cmd_bits[CMD_CLEAR];

  assign disp_clamped = (disp_value_q > DISP_HIGH) ? DISP_HIGH
                      : (disp_value_q < DISP_LOW) ? DISP_LOW
                      : disp_value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_apply_q  <= 1'b0;
      cmd_reinit_q <= 1'b0;
      cmd_sweep_q  <= 1'b0;
    end else begin
      cmd_apply_q  <= cmd_issue && cmd_bits[CMD_APPLY];
      cmd_reinit_q <= cmd_issue && cmd_bits[CMD_MIMO_REINIT];
      cmd_sweep_q  <= cmd_issue && cmd_bits[CMD_SWEEP_START];
    end
  end

  // Kept through a channel reset, so the generator restarts from it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_disp_q <= '0;
    end else if (cmd_issue && cmd_bits[CMD_APPLY]) begin
      apply_disp_q <= disp_clamped;
    end
  end

  // ----------------------------------------------------------------------------
  // Pending and active sets
  // ----------------------------------------------------------------------------
  // A pending set goes live at the boundary or as the channel enters reset.
  // A COMMIT in that same clock refills the pending set from the shadows.
  assign pending_apply = pending_valid_q && (in_boundary || in_channel_reset);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
    end else if (cmd_commit || pending_apply) begin
      pending_valid_q <= cmd_commit;
    end
  end

  // The pending set has no reset. It is read only while pending_valid_q is
  // high, and the COMMIT that sets the flag loads the set at the same edge.
  always_ff @(posedge clk) begin
    if (cmd_commit) begin
      pending_cfg_q <= shadow_cfg_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_cfg_q <= CFG_RESET;
    end else if (pending_apply) begin
      active_cfg_q <= pending_cfg_q;
    end
  end

  // A second COMMIT waits for the boundary that frees the pending set
  assign out_hold = in_select && in_access && in_write && reg_command && in_strb[0]
      && in_wdata[CMD_COMMIT] && pending_valid_q && !in_boundary && !in_channel_reset;

  // ----------------------------------------------------------------------------
  // Statistics
  // ----------------------------------------------------------------------------
  assign evt_count_increment[CNT_BANK_SWAPS] = INC_W'(in_evt.bank_swap);
  assign evt_count_increment[CNT_FFT_OVF] = INC_W'(in_evt.fft_ovf);
  assign evt_count_increment[CNT_IFFT_OVF] = INC_W'(in_evt.ifft_ovf);
  assign evt_count_increment[CNT_FARROW_CLAMPS] = INC_W'(in_evt.farrow_clamp);
  assign evt_count_increment[CNT_WORDS_INVALID] = INC_W'(in_evt.word_invalid);
  assign evt_count_increment[CNT_CYCLE_SLIPS] = INC_W'(in_evt.slips);
  assign evt_count_increment[CNT_FEC_SATS] = INC_W'(in_evt.fec_sats);
  assign evt_count_increment[CNT_DBP_SATS] = INC_W'(in_evt.dbp_sat);
  assign evt_count_increment[CNT_PILOT_ERRORS] = INC_W'(in_evt.pilot_errors);
  assign evt_count_increment[CNT_LOCK_LOSSES] = INC_W'(in_evt.pilot_losses);

  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_counter
    bmj_apb_regs_counter #(
        .INC_W(INC_W)
    ) u_counter (
        .clk             (clk),
        .rst_n           (rst_n),
        .in_channel_reset(in_channel_reset),
        .in_increment    (evt_count_increment[i]),
        .in_snapshot     (cmd_snapshot),
        .in_clear        (cmd_clear),
        .out_snapshot    (count_snapshot[i])
    );
  end

  // ----------------------------------------------------------------------------
  // Estimator status
  // ----------------------------------------------------------------------------
  // A new error wins over a clear in the same clock. The error flag is kept
  // through a channel reset, and errors reported during one are ignored.
  assign est_error_set = in_evt.est_start_error && !in_channel_reset;
  assign est_error_clear = reg_write && (in_offset == OFS_EST_STATUS) && in_strb[0]
      && in_wdata[EST_START_ERROR];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_error_q <= 1'b0;
    end else if (est_error_set || est_error_clear) begin
      est_error_q <= est_error_set;
    end
  end

  // The read includes an error of this clock, so a read right after the
  // refused SWEEP_START already sees it
  always_comb begin
    est_status_image                  = '0;
    est_status_image[EST_BUSY]        = in_stat.est_busy;
    est_status_image[EST_START_ERROR] = est_error_q || est_error_set;
    est_status_image[EST_FFT_OVF]     = (in_stat.est_fft_ovf != '0);
    est_status_image[EST_IFFT_OVF]    = (in_stat.est_ifft_ovf != '0);
  end

  // Events are ignored while the channel is in reset
  assign out_irq_event = in_channel_reset ? '0 : {
    in_evt.est_done,
    in_evt.word_invalid,
    (in_evt.fec_sats != '0),
    (in_evt.slips != '0),
    in_evt.farrow_clamp,
    in_evt.ifft_ovf,
    in_evt.fft_ovf,
    in_evt.bank_swap
  };

  assign out_irq2_event = in_channel_reset ? '0 : {
    {(IRQ_EVENTS - 3) {1'b0}},
    (in_evt.pilot_losses != '0),
    in_evt.pilot_lock,
    in_evt.dbp_sat
  };

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------
  assign out_soft_reset = ctrl_reset_soft_q;
  assign out_cfg = active_cfg_q;
  assign out_apply = cmd_apply_q;
  assign out_disp = apply_disp_q;
  assign out_mimo_reinit = cmd_reinit_q;
  assign out_sweep_start = cmd_sweep_q;

endmodule
