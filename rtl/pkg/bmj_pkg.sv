// ============================================================================
// bmj_pkg.sv
// Shared constants, datapath types and register fields
// ============================================================================

package bmj_pkg;

  // --------------------------------------------------------------------------
  // Fixed sizes
  // --------------------------------------------------------------------------
  localparam int ADC_W            = 8;     // ADC code width
  localparam int LANES            = 128;   // samples per clock per ADC lane
  localparam int NUM_ADC_LANES    = 4;     // XI, XQ, YI, YQ
  localparam int FFT_LANES        = 256;   // FFT points per clock
  localparam int SYMS             = 64;    // symbols per clock per polarization
  localparam int SAMPLE_W         = 16;    // datapath I or Q width
  localparam int SOFT_W           = 8;     // soft symbol I or Q width
  localparam int LOG2N_MAX        = 10;    // largest FFT is 1024 points
  localparam int NUM_CHANNELS_MAX = 4;
  localparam int PHASE_W          = 16;    // one turn is 2**PHASE_W
  localparam int MU_W             = 12;    // Farrow delay, signed, 2**MU_FRAC per sample
  localparam int MU_FRAC          = 11;
  localparam int MU_LIMIT         = 1 << (MU_FRAC - 1);  // 0.5 sample
  localparam int SYNTH_W          = 16;
  localparam int DISP_W           = 18;    // dispersion in ps/nm, signed
  localparam int CD_EDGE_W        = 10;    // dispersion band edge, Fs/1024 units
  localparam int CNT_W            = 32;    // statistics counters
  localparam int DESKEW_W         = 7;     // 0 to 127 samples
  localparam int BPS_W_MAX        = 15;    // largest half-window of the phase search
  localparam int DBP_TAPS         = 9;     // h[0] to h[8] of the 17-tap intensity filter
  localparam int DBP_TAP_W        = 16;    // signed, 2**DBP_TAP_FRAC is one
  localparam int DBP_TAP_FRAC     = 14;
  localparam int DBP_XI_W         = 18;    // signed, turns per code squared times 2**38

  localparam logic [SYNTH_W-1:0] SYNTH_MID = SYNTH_W'(1 << (SYNTH_W - 1));

  // --------------------------------------------------------------------------
  // Builds
  // --------------------------------------------------------------------------
  localparam int LARGE_NUM_CHANNELS = 4;
  localparam int LARGE_FFT_POINTS   = 1024;
  localparam int LARGE_DISP_MAX     = 50000;
  localparam int SMALL_NUM_CHANNELS = 2;
  localparam int SMALL_FFT_POINTS   = 256;
  localparam int SMALL_DISP_MAX     = 12000;

  // Clocks per FFT block (N/2 new samples at LANES per clock)
  function automatic int block_clocks(int fft_points);
    return fft_points / (2 * LANES);
  endfunction

  // Digit order of the forward FFT output. Clock c, lane l of a block holds
  // bin bitrev(c * lanes + l) over log2(points) bits. The inverse FFT takes
  // the same order, and the coefficient banks are stored in it.
  function automatic int perm_bin(int position, int log2_points);
    int bin;
    bin = 0;
    for (int b = 0; b < log2_points; b++) begin
      bin |= ((position >> b) & 1) << (log2_points - 1 - b);
    end
    return bin;
  endfunction

  // --------------------------------------------------------------------------
  // Datapath types
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] re;
    logic signed [SAMPLE_W-1:0] im;
  } cpx_t;

  typedef struct packed {
    logic signed [SOFT_W-1:0] re;
    logic signed [SOFT_W-1:0] im;
  } soft_t;

  typedef logic [PHASE_W-1:0] phase_t;

  // Carrier phase. theta is the phase that frequency and phase recovery
  // remove, so a recovered symbol is z = y * exp(-j * theta). The DD error
  // in the MIMO frame is therefore e = d * exp(+j * theta) - y.
  typedef phase_t theta_t;

  typedef enum logic [0:0] {
    MOD_QPSK  = 1'b0,
    MOD_16QAM = 1'b1
  } mod_e;

  typedef enum logic [1:0] {
    EQ_CMA = 2'd0,
    EQ_RDE = 2'd1,
    EQ_DD  = 2'd2
  } eq_mode_e;

  localparam int GRAD_POS_W = 4;

  // Block sideband, one per clock word, delayed beside the data by every unit
  typedef struct packed {
    logic                        valid;       // word holds accepted samples
    logic                        first;       // first clock word of a block
    logic [LOG2N_MAX-1:0]        fft_shift;   // forward stage shifts, bit s for stage s
    logic [LOG2N_MAX-1:0]        ifft_shift;  // inverse stage shifts
    mod_e                        modulation;
    logic signed [MU_W-1:0]      mu;          // Farrow delay for this block
    logic [GRAD_POS_W-1:0]       grad_pos;    // place in the MIMO update period
  } side_t;

  localparam side_t SIDE_IDLE = '{
    valid:      1'b0,
    first:      1'b0,
    fft_shift:  '0,
    ifft_shift: '0,
    modulation: MOD_QPSK,
    mu:         '0,
    grad_pos:   '0
  };

  // --------------------------------------------------------------------------
  // Backpropagation settings, tagged to a block beside the sideband
  // --------------------------------------------------------------------------
  typedef logic signed [DBP_TAP_W-1:0] dbp_tap_t;

  typedef struct packed {
    logic                         en;
    logic signed [DBP_XI_W-1:0]   xi;
    dbp_tap_t    [DBP_TAPS-1:0]   taps;   // taps[k] is h[k] = h[-k]
  } dbp_cfg_t;

  localparam dbp_tap_t DBP_TAP_ONE = dbp_tap_t'(1 << DBP_TAP_FRAC);

  // --------------------------------------------------------------------------
  // Pilot settings and pilot description of a word
  // --------------------------------------------------------------------------
  localparam int PILOT_SEQ_LEN = 64;                 // QPSK symbols of a pilot sequence
  localparam int PILOT_SEQ_W   = 2 * PILOT_SEQ_LEN;  // symbol i in bits 2i+1 (imag) and 2i (real)
  localparam int PILOT_IDX_W   = 6;

  typedef enum logic [1:0] {
    PILOT_OFF    = 2'd0,
    PILOT_SEARCH = 2'd1,
    PILOT_VERIFY = 2'd2,
    PILOT_LOCKED = 2'd3
  } pilot_state_e;

  typedef struct packed {
    logic                   en;
    logic [1:0]             spacing;      // log2(P) - 4
    logic [2:0]             dwell;        // D - 1, pilot frames per dwell
    logic [2:0]             half_window;  // M
    logic [3:0]             threshold;    // pilot errors a frame may have and pass
    logic [PILOT_SEQ_W-1:0] seq_x;
    logic [PILOT_SEQ_W-1:0] seq_y;
  } pilot_cfg_t;

  typedef struct packed {
    pilot_state_e           state;
    logic                   change;       // phase source differs from the word before
    logic                   sequence_id;  // 0 X sequence, 1 Y sequence
    logic [PILOT_IDX_W-1:0] position;
    logic [PILOT_IDX_W-1:0] shift;
    logic [1:0]             spacing;
    logic [PILOT_IDX_W-1:0] index;        // sequence index of the word's first pilot
    logic [2:0]             errors;       // pilot errors of a LOCKED word
    logic                   loss;         // first word after a lock loss
  } pilot_info_t;

  localparam logic [PILOT_SEQ_W-1:0] PILOT_SEQ_X_RESET =
      128'hCB5AA493_5DF5A324_7AE60C8B_8E889CE8;
  localparam logic [PILOT_SEQ_W-1:0] PILOT_SEQ_Y_RESET =
      128'hEAF558AC_26044573_71FDDEB8_846E45A8;

  // --------------------------------------------------------------------------
  // Channel configuration (committed set, applied at a block boundary)
  // --------------------------------------------------------------------------
  typedef struct packed {
    // ADC lane interface
    logic [NUM_ADC_LANES-1:0][DESKEW_W-1:0] deskew;       // XI, XQ, YI, YQ order: [0] is XI
    logic                            dc_en;
    logic                            gain_en;
    logic                            iq_en;
    logic [3:0]                      dc_shift;            // loop gain 2**-shift
    logic [3:0]                      gain_shift;
    logic [3:0]                      iq_shift;
    logic [15:0]                     gain_target;         // mean |s|^2 per polarization
    // Transforms
    logic [LOG2N_MAX-1:0]            fft_shift;
    logic [LOG2N_MAX-1:0]            ifft_shift;
    logic [CD_EDGE_W-1:0]            cd_edge;             // taken by the next APPLY
    // Timing recovery
    logic                            ted_ff_en;           // feed-forward mu to the Farrow
    logic                            ted_loop_en;         // synthesizer loop
    logic [7:0]                      ted_window;          // band-edge window in bins
    logic [3:0]                      ted_avg_log2;        // blocks averaged
    logic [3:0]                      ted_kp_shift;
    logic [3:0]                      ted_ki_shift;
    logic                            farrow_force_en;
    logic signed [MU_W-1:0]          farrow_force_mu;
    // MIMO
    mod_e                            modulation;
    logic                            mimo_force_en;
    eq_mode_e                        mimo_force_mode;
    logic                            mimo_freeze;
    logic [3:0]                      mimo_mu_cma;         // step 2**-shift
    logic [3:0]                      mimo_mu_rde;
    logic [3:0]                      mimo_mu_dd;
    logic [15:0]                     mimo_cma_updates;    // updates before leaving CMA
    logic [15:0]                     mimo_rde_updates;    // updates before leaving RDE
    logic [15:0]                     mimo_cma_radius;     // CMA radius of 16QAM words, Q.12
    // Frequency and phase
    logic                            foe_en;
    logic [3:0]                      foe_avg_log2;
    logic                            foe_ring_select;     // inner ring and corners of 16QAM
    logic [3:0]                      bps_half_window;     // W, window is 2W+1 symbols
    logic [7:0]                      bps_slip_threshold;  // top 8 bits of a phase_t
    // Output
    logic [15:0]                     fec_scale;           // Q8.8
    // Backpropagation
    dbp_cfg_t                        dbp;
    // Pilot-aided carrier recovery
    pilot_cfg_t                      pilot;
  } ch_cfg_t;

  // --------------------------------------------------------------------------
  // Channel events, counted by the register block
  // --------------------------------------------------------------------------
  localparam int SLIP_CNT_W = 8;
  localparam int SAT_CNT_W  = 9;

  typedef struct packed {
    logic                  bank_swap;      // coefficient bank swapped
    logic                  fft_ovf;        // forward saturation in a block
    logic                  ifft_ovf;       // inverse saturation in a block
    logic                  farrow_clamp;   // mu clamped for a block
    logic                  word_invalid;   // input word not accepted as valid
    logic [SLIP_CNT_W-1:0] slips;          // cycle slips this clock
    logic [SAT_CNT_W-1:0]  fec_sats;       // saturated soft components this clock
    logic                  est_done;       // dispersion sweep result written
    logic                  est_start_error; // sweep start ignored, one was pending
    logic                  dbp_sat;        // backpropagation intensity saturated in a block
    logic [3:0]            pilot_errors;   // pilot errors of locked words at the ports
    logic                  pilot_lock;     // a polarization entered LOCKED
    logic [1:0]            pilot_losses;   // lock losses at the ports
  } ch_evt_t;

  // --------------------------------------------------------------------------
  // Channel status, live values
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                      bank_valid;
    logic                      apply_busy;     // generation running or waiting
    logic signed [DISP_W-1:0]  disp_active;
    logic signed [PHASE_W-1:0] ted_tau;
    logic [SYNTH_W-1:0]        synth_word;
    eq_mode_e                  mimo_mode;
    logic [15:0]               mimo_updates;
    logic signed [PHASE_W-1:0] foe_step;       // phase step per symbol
    logic                      est_busy;       // capture, request or sweep pending
    logic signed [DISP_W-1:0]  est_disp;       // last sweep result, ps/nm
    logic [31:0]               est_cost;
    logic signed [15:0]        est_freq;       // offset estimate, turns of Fs * 2**16
    logic [31:0]               est_cycles;     // sweep clocks from grant to result
    logic [15:0]               est_fft_ovf;    // saturated forward blocks of the last sweep
    logic [15:0]               est_ifft_ovf;   // saturated inverse blocks of the last sweep
    logic [31:0]               pilot;          // PILOT_STATUS of the word at the ports
  } ch_stat_t;

  // --------------------------------------------------------------------------
  // Unit latencies in clocks, input port to output port, every build
  // --------------------------------------------------------------------------
  localparam int LAT_ADC_IF  = 10;
  localparam int LAT_CD_MULT = 5;
  localparam int LAT_DBP     = 14;
  localparam int LAT_FARROW  = 8;
  localparam int LAT_MIMO    = 6;
  localparam int LAT_FOE     = 12;
  localparam int LAT_PILOT   = 24;
  localparam int LAT_BPS     = 32;
  localparam int LAT_FEC     = 3;

  // --------------------------------------------------------------------------
  // Symbol scale
  // --------------------------------------------------------------------------
  // A unit-power constellation point is SYM_UNIT in the symbol domain, so
  // QPSK sits at +-SYM_UNIT/sqrt(2) and 16QAM at {1, 3} * SYM_UNIT/sqrt(10)
  localparam int SYM_UNIT = 4096;

  // --------------------------------------------------------------------------
  // MIMO gradient symbols and their return from carrier recovery
  // --------------------------------------------------------------------------
  // Symbol positions g * GRAD_STRIDE of every word feed the tap update
  localparam int GRAD_SYMS   = 4;
  localparam int GRAD_STRIDE = SYMS / GRAD_SYMS;

  typedef struct packed {
    logic                         valid;    // returned word was valid
    cpx_t   [GRAD_SYMS-1:0]       dec_x;    // decisions, recovered frame, symbol scale
    cpx_t   [GRAD_SYMS-1:0]       dec_y;
    theta_t [GRAD_SYMS-1:0]       theta_x;  // total phase removed from each symbol
    theta_t [GRAD_SYMS-1:0]       theta_y;
  } grad_ret_t;

  // Clocks from a MIMO output word to its gradient return at the MIMO
  localparam int LAT_GRAD_RET = LAT_FOE + LAT_PILOT + LAT_BPS;

  // --------------------------------------------------------------------------
  // Configuration reset values
  // --------------------------------------------------------------------------
  // Default schedules split the 1/N of the round trip between the two
  // transforms, one shift on every other stage, so FFT to IFFT has unit gain
  function automatic logic [LOG2N_MAX-1:0] shift_mask(int log2_points, bit odd);
    logic [LOG2N_MAX-1:0] mask;
    mask = '0;
    for (int s = 0; s < LOG2N_MAX; s++) begin
      if (s < log2_points && ((s % 2) == int'(odd))) mask[s] = 1'b1;
    end
    return mask;
  endfunction

  function automatic ch_cfg_t cfg_reset(int log2_points);
    ch_cfg_t cfg;
    cfg                    = '0;
    cfg.dc_en              = 1'b1;
    cfg.gain_en            = 1'b1;
    cfg.iq_en              = 1'b1;
    cfg.dc_shift           = 4'd10;
    cfg.gain_shift         = 4'd10;
    cfg.iq_shift           = 4'd10;
    cfg.gain_target        = 16'd2048;
    cfg.fft_shift          = shift_mask(log2_points, 1'b0);
    cfg.ifft_shift         = shift_mask(log2_points, 1'b1);
    cfg.cd_edge            = 10'd308;
    cfg.ted_ff_en          = 1'b1;
    cfg.ted_loop_en        = 1'b1;
    cfg.ted_window         = 8'd16;
    cfg.ted_avg_log2       = 4'd4;
    cfg.ted_kp_shift       = 4'd4;
    cfg.ted_ki_shift       = 4'd10;
    cfg.modulation         = MOD_QPSK;
    cfg.mimo_force_mode    = EQ_CMA;
    cfg.mimo_mu_cma        = 4'd10;
    cfg.mimo_mu_rde        = 4'd10;
    cfg.mimo_mu_dd         = 4'd10;
    cfg.mimo_cma_updates   = 16'd256;
    cfg.mimo_rde_updates   = 16'd256;
    cfg.mimo_cma_radius    = 16'd5407;
    cfg.foe_en             = 1'b1;
    cfg.foe_avg_log2       = 4'd6;
    cfg.bps_half_window    = 4'd7;
    cfg.bps_slip_threshold = 8'h1c;
    cfg.fec_scale          = 16'd96;
    cfg.dbp.taps[0]        = DBP_TAP_ONE;
    cfg.pilot.spacing      = 2'd1;
    cfg.pilot.dwell        = 3'd1;
    cfg.pilot.half_window  = 3'd1;
    cfg.pilot.threshold    = 4'd8;
    cfg.pilot.seq_x        = PILOT_SEQ_X_RESET;
    cfg.pilot.seq_y        = PILOT_SEQ_Y_RESET;
    return cfg;
  endfunction

  // --------------------------------------------------------------------------
  // CORDIC arctangents
  // --------------------------------------------------------------------------
  // atan(2**-i) for i = 0 to ATAN_STEPS-1, in turns scaled by 2**ATAN_FRAC
  localparam int ATAN_STEPS = 22;
  localparam int ATAN_FRAC = 24;
  localparam logic [ATAN_STEPS-1:0][ATAN_FRAC-1:0] ATAN_TURNS = {
    24'd1,
    24'd3,
    24'd5,
    24'd10,
    24'd20,
    24'd41,
    24'd81,
    24'd163,
    24'd326,
    24'd652,
    24'd1304,
    24'd2608,
    24'd5215,
    24'd10430,
    24'd20860,
    24'd41718,
    24'd83416,
    24'd166669,
    24'd332050,
    24'd654136,
    24'd1238021,
    24'd2097152
  };

endpackage
