// ============================================================================
// bmj_tb_reg_model.svh
// Register mirror and expected response of every transfer
// ============================================================================

class bmj_tb_reg_model;
  bmj_tb_cfg        cfg;
  bit        [31:0] channel_regs      [NUM_CHANNELS_MAX][bit [7:0]];
  bit        [31:0] scratch;
  bit        [31:0] irq_enable;
  bit        [31:0] irq2_enable;
  int               transfers_checked;

  function new(bmj_tb_cfg cfg);
    this.cfg = cfg;
    reset();
  endfunction

  function void reset();
    scratch    = 0;
    irq_enable = 0;
    irq2_enable = 0;
    for (int c = 0; c < NUM_CHANNELS_MAX; c++) begin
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

  // The second pair holds event 0 of each channel only
  function bit [31:0] irq2_mask();
    bit [31:0] mask;
    mask = 0;
    for (int c = 0; c < cfg.num_channels; c++) mask[8*c] = 1'b1;
    return mask;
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
      default: ;
    endcase
    return "";
  endfunction
endclass
