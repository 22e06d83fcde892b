// ============================================================================
// bmj_apb_regs_chk.sv
// APB4 protocol and register block invariants
// ============================================================================

module bmj_apb_regs_chk #(
    parameter int NUM_CHANNELS = 4,
    parameter int FFT_POINTS   = 1024,
    parameter int DISP_MAX     = 50000
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     sync_released,
    input logic                                                     psel,
    input logic                                                     penable,
    input logic                                                     pwrite,
    input logic             [            11:0]                      paddr,
    input logic             [            31:0]                      pwdata,
    input logic             [             3:0]                      pstrb,
    input logic             [            31:0]                      prdata,
    input logic                                                     pready,
    input logic                                                     pslverr,
    input logic                                                     irq,
    input logic             [NUM_CHANNELS-1:0]                      ch_in_reset,
    input logic             [NUM_CHANNELS-1:0]                      ch_boundary,
    input bmj_pkg::ch_cfg_t [NUM_CHANNELS-1:0]                      ch_cfg,
    input logic             [NUM_CHANNELS-1:0]                      ch_apply,
    input logic signed      [NUM_CHANNELS-1:0][bmj_pkg::DISP_W-1:0] ch_disp,
    input logic             [NUM_CHANNELS-1:0]                      ch_mimo_reinit,
    input logic             [NUM_CHANNELS-1:0]                      ch_sweep_start
);

  localparam int BLOCK_CLOCKS = bmj_pkg::block_clocks(FFT_POINTS);
  localparam int WAIT_W = 8;
  localparam logic [7:0] OFS_CMD = 8'h04;
  localparam int CMD_COMMIT = 1;
  localparam logic signed [bmj_pkg::DISP_W-1:0] DISP_HIGH = bmj_pkg::DISP_W'(DISP_MAX);
  localparam logic signed [bmj_pkg::DISP_W-1:0] DISP_LOW = bmj_pkg::DISP_W'(-DISP_MAX);

  logic              apb_access;
  logic              apb_complete;
  logic              apb_wait;
  logic              apb_setup;
  logic              apb_commit;
  logic              apb_stable;
  logic [WAIT_W-1:0] apb_wait_count_q;
  logic [      11:0] apb_addr_q;
  logic              apb_write_q;
  logic [      31:0] apb_wdata_q;
  logic [       3:0] apb_strb_q;

  assign apb_access = psel && penable;
  assign apb_complete = apb_access && pready;
  assign apb_wait = apb_access && !pready;
  assign apb_setup = psel && !penable;
  assign apb_commit   = pwrite && pstrb[0] && pwdata[CMD_COMMIT]
      && (paddr[7:0] == OFS_CMD) && (paddr[11:8] != 4'd0);
  assign apb_stable   = (paddr == apb_addr_q) && (pwrite == apb_write_q)
      && (pwdata == apb_wdata_q) && (pstrb == apb_strb_q);

  always_ff @(posedge clk) begin
    apb_addr_q  <= paddr;
    apb_write_q <= pwrite;
    apb_wdata_q <= pwdata;
    apb_strb_q  <= pstrb;
  end

  // ----------------------------------------------------------------------------
  // Response rules
  // ----------------------------------------------------------------------------
  a_pslverr_in_access :
  assert property (@(posedge clk) pslverr |-> apb_complete);

  // Checked on every change, because the reset asserts between clock edges
  always_comb begin
    a_pready_low_in_reset : assert final (rst_n || !pready);
    a_released_with_reset : assert final (sync_released == rst_n);
  end

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({pready, pslverr, irq}));

  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      (apb_complete && !pwrite && !pslverr) |-> !$isunknown(
      prdata
  ));

  // Only a COMMIT write to a channel page may hold the bus
  a_wait_only_commit :
  assert property (@(posedge clk) disable iff (!rst_n) apb_wait |-> apb_commit);

  // ----------------------------------------------------------------------------
  // Master rules
  // ----------------------------------------------------------------------------
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> apb_access);

  a_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> apb_stable);

  a_wait_stable :
  assert property (@(posedge clk) disable iff (!rst_n) apb_wait |=> (apb_access && apb_stable));

  a_enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n) apb_complete |=> !penable);

  // ----------------------------------------------------------------------------
  // COMMIT wait bound
  // ----------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_wait_count_q <= '0;
    end else if (apb_wait) begin
      apb_wait_count_q <= apb_wait_count_q + 1'b1;
    end else begin
      apb_wait_count_q <= '0;
    end
  end

  a_commit_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) apb_wait_count_q <= WAIT_W'(BLOCK_CLOCKS));

  c_commit_waits :
  cover property (@(posedge clk) disable iff (!rst_n) apb_wait);

  c_slave_error :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr);

  // ----------------------------------------------------------------------------
  // Channel outputs
  // ----------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    a_cfg_at_boundary :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        ch_cfg[c]
    ) |-> $past(
        ch_boundary[c] || ch_in_reset[c]
    ));

    a_boundary_out_of_reset :
    assert property (@(posedge clk) disable iff (!rst_n) ch_in_reset[c] |-> !ch_boundary[c]);

    a_apply_one_clock :
    assert property (@(posedge clk) disable iff (!rst_n) ch_apply[c] |=> !ch_apply[c]);

    a_reinit_one_clock :
    assert property (@(posedge clk) disable iff (!rst_n) ch_mimo_reinit[c] |=> !ch_mimo_reinit[c]);

    a_sweep_one_clock :
    assert property (@(posedge clk) disable iff (!rst_n) ch_sweep_start[c] |=> !ch_sweep_start[c]);

    a_sweep_out_of_reset :
    assert property (@(posedge clk) disable iff (!rst_n) ch_sweep_start[c] |-> $past(
        !ch_in_reset[c]
    ));

    c_sweep_start :
    cover property (@(posedge clk) disable iff (!rst_n) ch_sweep_start[c]);

    a_apply_out_of_reset :
    assert property (@(posedge clk) disable iff (!rst_n) ch_apply[c] |-> $past(!ch_in_reset[c]));

    a_disp_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) ($signed(
        ch_disp[c]
    ) <= DISP_HIGH) && ($signed(
        ch_disp[c]
    ) >= DISP_LOW));

    c_cfg_in_reset :
    cover property (@(posedge clk) disable iff (!rst_n) $changed(
        ch_cfg[c]
    ) && $past(
        ch_in_reset[c]
    ));
  end

endmodule

bind bmj_apb_regs bmj_apb_regs_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .FFT_POINTS  (FFT_POINTS),
    .DISP_MAX    (DISP_MAX)
) u_bmj_apb_regs_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .sync_released (sync_released),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .pstrb         (pstrb),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .irq           (irq),
    .ch_in_reset   (ch_in_reset),
    .ch_boundary   (ch_boundary),
    .ch_cfg        (ch_cfg),
    .ch_apply      (ch_apply),
    .ch_disp       (ch_disp),
    .ch_mimo_reinit(ch_mimo_reinit),
    .ch_sweep_start(ch_sweep_start)
);
