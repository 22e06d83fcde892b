// ============================================================================
// bmj_tb_reg_model.svh
// Register mirror and expected response of every transfer
// ============================================================================

class bmj_tb_reg_model;
  bmj_tb_cfg        cfg;
  bit        [31:0] channel_regs       [NUM_CHANNELS_MAX][bit [7:0]];
  bit        [31:0] scratch;
  bit        [31:0] irq_enable;
  bit        [31:0] irq2_enable;
  int               transfers_checked;

  // Set by a COMMIT of PILOT_CTRL.EN. Until then the pilot status, counters
  // and events of the channel read zero.
  bit               pilot_committed    [NUM_CHANNELS_MAX];
  int               pilot_status_reads;

  function new(bmj_tb_cfg cfg);
    this.cfg = cfg;
    reset();
  endfunction

  function void reset();
    scratch    = 0;
    irq_enable = 0;
    irq2_enable = 0;
    for (int c = 0; c < NUM_CHANNELS_MAX; c++) begin
      pilot_committed[c] = 0;
      channel_regs[c].delete();
      channel_regs[c][CH_CTRL] = 0;
      foreach (CH_CFG_OFFSETS[i])
      channel_regs[c][CH_CFG_OFFSETS[i]] = ch_reset_value(CH_CFG_OFFSETS[i], cfg.fft_points);
    end
  endfunction

  // Interrupt bits that exist in this build: events 0 to 7 of each channel
  function bit [31:0] irq_mask();
    bit [31:0] mask;
    mask = 0;
    for (int c = 0; c < cfg.num_channels; c++) mask[8*c+:8] = 8'hFF;
    return mask;
  endfunction

  // The second pair holds events 0 to 2 of each channel
  function bit [31:0] irq2_mask();
    bit [31:0] mask;
    mask = 0;
    for (int c = 0; c < cfg.num_channels; c++) mask[8*c+:3] = 3'h7;
    return mask;
  endfunction

  // Pilot events of channels that never had pilot mode committed
  function bit [31:0] irq2_pilot_quiet_mask();
    bit [31:0] mask;
    mask = 0;
    for (int c = 0; c < cfg.num_channels; c++) if (!pilot_committed[c]) mask[8*c+1+:2] = 2'h3;
    return mask;
  endfunction

  // Field rules of PILOT_STATUS; empty when the value can be right
  function string pilot_status_error(int page, bit [31:0] value);
    bit [31:0] ctrl;
    int        spacing;
    ctrl    = channel_regs[page][CH_PILOT_CTRL];
    spacing = pilot_spacing(ctrl);
    pilot_status_reads++;
    if (!pilot_committed[page] && value != 0)
      return $sformatf("PILOT_STATUS 0x%08h with pilot mode never committed", value);
    for (int p = 0; p < 2; p++) begin
      bit [15:0] half;
      int        state;
      half  = value[16*p+:16];
      state = int'(half[1:0]);
      if (state inside {PILOT_STATE_OFF, PILOT_STATE_SEARCH} && half[15:2] != 0)
        return $sformatf(
            "PILOT_STATUS 0x%08h: %s in state %0d with candidate fields set",
            value,
            p == 0 ? "X" : "Y",
            state
        );
      if (state inside {PILOT_STATE_VERIFY, PILOT_STATE_LOCKED} && half[3] != (half[2] ^ 1'(p)))
        return $sformatf(
            "PILOT_STATUS 0x%08h: %s exchanged flag against its sequence", value, p == 0 ? "X" : "Y"
        );
      // The spacing of a verified candidate is that of its word, which may
      // follow a later COMMIT, so only the largest spacing bounds the position
      if (int'(half[9:4]) >= 64) return "PILOT_STATUS position out of range";
      if (spacing == 0) return "PILOT_CTRL spacing decode";
    end
    return "";
  endfunction

  static function bit [31:0] byte_mask(bit [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // Decode an address: -1 for the global page, channel number, or -2 if unmapped
  function int page_of(bit [11:0] address);
    int page;
    page = int'(address[11:8]);
    if (page == 0) return -1;
    if (page <= cfg.num_channels) return page - 1;
    return -2;
  endfunction

  function acc_e access_of(bit [11:0] address);
    int page;
    page = page_of(address);
    if (address[1:0] != 0 || page == -2) return ACC_NONE;
    if (page == -1) return global_access(address[7:0]);
    return ch_access(address[7:0]);
  endfunction

  // Expected pslverr; unknown is set when the channel state is open
  function bit expect_error(bit write, bit [11:0] address, const ref bit in_reset[NUM_CHANNELS_MAX],
                            const ref bit unknown[NUM_CHANNELS_MAX], output bit undecided);
    acc_e access;
    int   page;
    undecided = 0;
    access    = access_of(address);
    page      = page_of(address);
    if (access == ACC_NONE) return 1;
    if (write && access == ACC_RO) return 1;
    if (page >= 0) begin
      bit gated;
      // Commands, status, counters and the estimator are refused in reset
      gated = (write && (address[7:0] == CH_CMD || access == ACC_W1C)) ||
              (!write && (access == ACC_RO || access == ACC_W1C));
      if (gated && unknown[page]) undecided = 1;
      if (gated && in_reset[page]) return 1;
    end
    return 0;
  endfunction

  static function bit [31:0] sign_extend(bit [31:0] value, int bits);
    bit [31:0] result;
    result = value;
    for (int b = bits; b < 32; b++) result[b] = value[bits-1];
    return result;
  endfunction

  // Check one completed transfer and update the mirror. Returns a
  // description of the first mismatch, empty when the transfer is right.
  function string observe(bit write, bit [11:0] address, bit [31:0] wdata, bit [3:0] strobe,
                          bit [31:0] rdata, bit error, const ref bit in_reset[NUM_CHANNELS_MAX],
                          const ref bit unknown[NUM_CHANNELS_MAX]);
    bit          undecided;
    bit          expected_error;
    acc_e        access;
    int          page;
    bit   [ 7:0] offset;
    bit   [31:0] mask;
    bit   [31:0] expected;
    transfers_checked++;
    expected_error = expect_error(write, address, in_reset, unknown, undecided);
    access         = access_of(address);
    page           = page_of(address);
    offset         = address[7:0];
    if (!undecided && error != expected_error) begin
      return $sformatf(
          "%s 0x%03h: pslverr %0d, expected %0d",
          write ? "write" : "read",
          address,
          error,
          expected_error
      );
    end
    if (error) return "";
    mask = byte_mask(strobe);
    if (write) begin
      if (page == -1 && address == REG_SCRATCH) scratch = (scratch & ~mask) | (wdata & mask);
      if (page == -1 && address == REG_IRQ_ENABLE) begin
        irq_enable = (irq_enable & ~mask) | (wdata & mask & irq_mask());
      end
      if (page == -1 && address == REG_IRQ2_ENABLE) begin
        irq2_enable = (irq2_enable & ~mask) | (wdata & mask & irq2_mask());
      end
      if (page >= 0 && access == ACC_RW) begin
        channel_regs[page][offset] = (channel_regs[page][offset] & ~mask) |
            (wdata & mask & ch_mask(offset));
        if (offset == CH_PILOT_CTRL)
          channel_regs[page][offset] = pilot_ctrl_store(channel_regs[page][offset]);
      end
      return "";
    end

    // Reads
    if (page == -1) begin
      case (address)
        REG_ID:          expected = ID_VALUE;
        REG_VERSION:     expected = VERSION_VALUE;
        REG_BUILD:       expected = 32'(cfg.num_channels) | (32'(cfg.log2_points) << 8);
        REG_DISP_MAX:    expected = 32'(cfg.disp_max);
        REG_LATENCY:     expected = 32'(cfg.latency);
        REG_IRQ_ENABLE:  expected = irq_enable;
        REG_IRQ2_ENABLE: expected = irq2_enable;
        REG_SCRATCH:     expected = scratch;
        REG_IRQ_STATUS: begin
          if ((rdata & ~irq_mask()) != 0)
            return $sformatf("IRQ_STATUS 0x%08h sets undefined bits", rdata);
          return "";
        end
        REG_IRQ2_STATUS: begin
          if ((rdata & ~irq2_mask()) != 0)
            return $sformatf("IRQ2_STATUS 0x%08h sets undefined bits", rdata);
          if ((rdata & irq2_pilot_quiet_mask()) != 0)
            return $sformatf(
                "IRQ2_STATUS 0x%08h flags a pilot event with pilot mode never committed", rdata
            );
          return "";
        end
        default:         return "";
      endcase
      if (rdata != expected)
        return $sformatf("read 0x%03h: 0x%08h, expected 0x%08h", address, rdata, expected);
      return "";
    end
    if (access == ACC_RW) begin
      expected = channel_regs[page][offset];
      if (offset == CH_DISP) expected = sign_extend(expected, DISP_W);
      if (offset == CH_DBP_XI) expected = sign_extend(expected, DBP_XI_W);
      if (rdata != expected)
        return $sformatf("read 0x%03h: 0x%08h, expected 0x%08h", address, rdata, expected);
      return "";
    end
    if (access == ACC_WO && rdata != 0)
      return $sformatf("read of CMD 0x%03h returned 0x%08h", address, rdata);
    case (offset)
      CH_STATUS:
      if ((rdata & ~32'h37) != 0) return $sformatf("STATUS 0x%08h sets undefined bits", rdata);
      CH_DISP_ACTIVE:
      if (rdata != sign_extend(rdata, DISP_W))
        return $sformatf("DISP_ACTIVE 0x%08h not sign-extended", rdata);
      CH_EST_DISP:
      if (rdata != sign_extend(rdata, DISP_W))
        return $sformatf("EST_DISP 0x%08h not sign-extended", rdata);
      CH_EST_STATUS:
      if (rdata[31:4] != 0) return $sformatf("EST_STATUS 0x%08h sets undefined bits", rdata);
      CH_TED_TAU, CH_FOE_STEP, CH_EST_FREQ: begin
        if (rdata != sign_extend(rdata, 16))
          return $sformatf("0x%03h 0x%08h not sign-extended", address, rdata);
      end
      CH_SYNTH, CH_MIMO_COUNT:
      if (rdata[31:16] != 0) return $sformatf("0x%03h 0x%08h sets undefined bits", address, rdata);
      CH_PILOT_STATUS: return pilot_status_error(page, rdata);
      CH_PILOT_ERRORS, CH_LOCK_LOSSES:
      if (!pilot_committed[page] && rdata != 0)
        return $sformatf("0x%03h 0x%08h counts with pilot mode never committed", address, rdata);
      default: ;
    endcase
    return "";
  endfunction
endclass
