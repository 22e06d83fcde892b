// ============================================================================
// bmj_apb_regs.sv
// APB4 register block with global and channel pages
// ============================================================================

module bmj_apb_regs #(
    parameter int NUM_CHANNELS = 4,
    parameter int FFT_POINTS   = 1024,
    parameter int DISP_MAX     = 50000,
    parameter int LATENCY      = 0
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      sync_released,
    // APB4
    input  logic                                                      psel,
    input  logic                                                      penable,
    input  logic                                                      pwrite,
    input  logic              [            11:0]                      paddr,
    input  logic              [            31:0]                      pwdata,
    input  logic              [             3:0]                      pstrb,
    input  logic              [             2:0]                      pprot,
    output logic              [            31:0]                      prdata,
    output logic                                                      pready,
    output logic                                                      pslverr,
    output logic                                                      irq,
    // Channels
    input  logic              [NUM_CHANNELS-1:0]                      ch_in_reset,
    input  logic              [NUM_CHANNELS-1:0]                      ch_boundary,
    output logic              [NUM_CHANNELS-1:0]                      ch_soft_reset,
    output bmj_pkg::ch_cfg_t  [NUM_CHANNELS-1:0]                      ch_cfg,
    output logic              [NUM_CHANNELS-1:0]                      ch_apply,
    output logic signed       [NUM_CHANNELS-1:0][bmj_pkg::DISP_W-1:0] ch_disp,
    output logic              [NUM_CHANNELS-1:0]                      ch_mimo_reinit,
    output logic              [NUM_CHANNELS-1:0]                      ch_sweep_start,
    input  bmj_pkg::ch_evt_t  [NUM_CHANNELS-1:0]                      ch_evt,
    input  bmj_pkg::ch_stat_t [NUM_CHANNELS-1:0]                      ch_stat
);

  localparam int ADDR_W = 12;
  localparam int DATA_W = 32;
  localparam int STRB_W = DATA_W / 8;
  localparam int PAGE_W = 4;
  localparam int OFFSET_W = 8;
  localparam int LOG2_POINTS = $clog2(FFT_POINTS);
  localparam int IRQ_STRIDE = 8;
  localparam int IRQ_EVENTS = 8;
  localparam int IRQ2_EVENTS = 3;

  // ----------------------------------------------------------------------------
  // Global page
  // ----------------------------------------------------------------------------
  localparam logic [OFFSET_W-1:0] OFS_ID = 8'h00;
  localparam logic [OFFSET_W-1:0] OFS_VERSION = 8'h04;
  localparam logic [OFFSET_W-1:0] OFS_BUILD = 8'h08;
  localparam logic [OFFSET_W-1:0] OFS_DISP_MAX = 8'h0C;
  localparam logic [OFFSET_W-1:0] OFS_LATENCY = 8'h10;
  localparam logic [OFFSET_W-1:0] OFS_IRQ_STATUS = 8'h14;
  localparam logic [OFFSET_W-1:0] OFS_IRQ_ENABLE = 8'h18;
  localparam logic [OFFSET_W-1:0] OFS_SCRATCH = 8'h1C;
  localparam logic [OFFSET_W-1:0] OFS_IRQ2_STATUS = 8'h20;
  localparam logic [OFFSET_W-1:0] OFS_IRQ2_ENABLE = 8'h24;

  localparam logic [DATA_W-1:0] ID_VALUE = 32'h424D_4A43;
  localparam logic [DATA_W-1:0] VERSION_VALUE = 32'h0001_0002;
  localparam logic [DATA_W-1:0] BUILD_VALUE = {20'd0, 4'(LOG2_POINTS), 4'd0, 4'(NUM_CHANNELS)};
  localparam logic [DATA_W-1:0] DISP_MAX_VALUE = DATA_W'(DISP_MAX);
  localparam logic [DATA_W-1:0] LATENCY_VALUE = DATA_W'(LATENCY);

  // Status bits of channels that the build has
  function automatic logic [DATA_W-1:0] irq_bits_mask(int events);
    logic [DATA_W-1:0] mask;
    mask = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int e = 0; e < events; e++) begin
        mask[IRQ_STRIDE*c+e] = 1'b1;
      end
    end
    return mask;
  endfunction

  localparam logic [DATA_W-1:0] IRQ_MASK = irq_bits_mask(IRQ_EVENTS);
  localparam logic [DATA_W-1:0] IRQ2_MASK = irq_bits_mask(IRQ2_EVENTS);

  // ----------------------------------------------------------------------------
  // Signals
  // ----------------------------------------------------------------------------
  logic [      ADDR_W-1:0]             apb_addr_q;
  logic                                apb_write_q;
  logic [      DATA_W-1:0]             apb_wdata_q;
  logic [      STRB_W-1:0]             apb_strb_q;
  logic [      PAGE_W-1:0]             apb_page;
  logic [    OFFSET_W-1:0]             apb_offset;
  logic                                apb_access;
  logic                                apb_complete;
  logic                                unused_pprot;

  logic                                global_select;
  logic [      DATA_W-1:0]             global_rdata;
  logic [      DATA_W-1:0]             global_merged;
  logic                                global_mapped;
  logic                                global_read_only;
  logic                                global_error;
  logic                                global_write;

  logic [      DATA_W-1:0]             irq_status_q;
  logic [      DATA_W-1:0]             irq_enable_q;
  logic [      DATA_W-1:0]             scratch_q;
  logic [      DATA_W-1:0]             irq_clear;
  logic [      DATA_W-1:0]             irq_event;
  logic [      DATA_W-1:0]             irq2_status_q;
  logic [      DATA_W-1:0]             irq2_enable_q;
  logic [      DATA_W-1:0]             irq2_clear;
  logic [      DATA_W-1:0]             irq2_event;
  logic [      DATA_W-1:0]             write_ones;

  logic [NUM_CHANNELS-1:0]             page_select;
  logic [NUM_CHANNELS-1:0][DATA_W-1:0] page_rdata;
  logic [NUM_CHANNELS-1:0]             page_error;
  logic [NUM_CHANNELS-1:0]             page_hold;
  logic [NUM_CHANNELS-1:0][       7:0] page_irq_event;
  logic [NUM_CHANNELS-1:0][       7:0] page_irq2_event;
  logic                                page_missing;
  logic [      DATA_W-1:0]             read_data;

  // ----------------------------------------------------------------------------
  // Transfer capture
  // ----------------------------------------------------------------------------
  // Address, direction, data and strobes are stable from the setup phase, so
  // the access phase decodes from these flops and no APB input reaches prdata
  always_ff @(posedge clk) begin
    if (psel) begin
      apb_addr_q  <= paddr;
      apb_write_q <= pwrite;
      apb_wdata_q <= pwdata;
      apb_strb_q  <= pstrb;
    end
  end

  assign apb_page      = apb_addr_q[ADDR_W-1:OFFSET_W];
  assign apb_offset    = apb_addr_q[OFFSET_W-1:0];
  assign apb_access    = psel && penable;
  assign apb_complete  = apb_access && pready;

  // pprot carries no meaning for this slave
  assign unused_pprot  = ^pprot;

  // ----------------------------------------------------------------------------
  // Global registers
  // ----------------------------------------------------------------------------
  assign global_select = (apb_page == '0);

  always_comb begin
    global_rdata     = '0;
    global_mapped    = 1'b1;
    global_read_only = 1'b0;
    case (apb_offset)
      OFS_ID: begin
        global_rdata     = ID_VALUE;
        global_read_only = 1'b1;
      end
      OFS_VERSION: begin
        global_rdata     = VERSION_VALUE;
        global_read_only = 1'b1;
      end
      OFS_BUILD: begin
        global_rdata     = BUILD_VALUE;
        global_read_only = 1'b1;
      end
      OFS_DISP_MAX: begin
        global_rdata     = DISP_MAX_VALUE;
        global_read_only = 1'b1;
      end
      OFS_LATENCY: begin
        global_rdata     = LATENCY_VALUE;
        global_read_only = 1'b1;
      end
      OFS_IRQ_STATUS:  global_rdata = irq_status_q;
      OFS_IRQ_ENABLE:  global_rdata = irq_enable_q;
      OFS_SCRATCH:     global_rdata = scratch_q;
      OFS_IRQ2_STATUS: global_rdata = irq2_status_q;
      OFS_IRQ2_ENABLE: global_rdata = irq2_enable_q;
      default:         global_mapped = 1'b0;
    endcase
  end

  assign global_error = global_select && (!global_mapped || (apb_write_q && global_read_only));
  assign global_write = global_select && apb_complete && apb_write_q && !global_error;

  always_comb begin
    for (int b = 0; b < STRB_W; b++) begin
      global_merged[8*b+:8] = apb_strb_q[b] ? apb_wdata_q[8*b+:8] : global_rdata[8*b+:8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch_q <= '0;
    end else if (global_write && (apb_offset == OFS_SCRATCH)) begin
      scratch_q <= global_merged;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (global_write && (apb_offset == OFS_IRQ_ENABLE)) begin
      irq_enable_q <= global_merged & IRQ_MASK;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq2_enable_q <= '0;
    end else if (global_write && (apb_offset == OFS_IRQ2_ENABLE)) begin
      irq2_enable_q <= global_merged & IRQ2_MASK;
    end
  end

  // ----------------------------------------------------------------------------
  // Interrupt status
  // ----------------------------------------------------------------------------
  // Clear uses the strobed write data only, and a new event in the same clock
  // wins over the clear
  always_comb begin
    for (int b = 0; b < STRB_W; b++) begin
      write_ones[8*b+:8] = apb_strb_q[b] ? apb_wdata_q[8*b+:8] : 8'd0;
    end
  end

  assign irq_clear  = (global_write && (apb_offset == OFS_IRQ_STATUS)) ? write_ones : '0;
  assign irq2_clear = (global_write && (apb_offset == OFS_IRQ2_STATUS)) ? write_ones : '0;

  always_comb begin
    irq_event  = '0;
    irq2_event = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      irq_event[IRQ_STRIDE*c+:IRQ_STRIDE]  = page_irq_event[c];
      irq2_event[IRQ_STRIDE*c+:IRQ_STRIDE] = page_irq2_event[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if ((irq_clear != '0) || (irq_event != '0)) begin
      irq_status_q <= ((irq_status_q & ~irq_clear) | irq_event) & IRQ_MASK;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq2_status_q <= '0;
    end else if ((irq2_clear != '0) || (irq2_event != '0)) begin
      irq2_status_q <= ((irq2_status_q & ~irq2_clear) | irq2_event) & IRQ2_MASK;
    end
  end

  assign irq = (|(irq_status_q & irq_enable_q)) || (|(irq2_status_q & irq2_enable_q));

  // ----------------------------------------------------------------------------
  // Channel pages
  // ----------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_page
    assign page_select[c] = (apb_page == PAGE_W'(c + 1));

    bmj_apb_regs_page #(
        .LOG2_POINTS(LOG2_POINTS),
        .DISP_MAX   (DISP_MAX)
    ) u_page (
        .clk             (clk),
        .rst_n           (rst_n),
        .in_select       (page_select[c]),
        .in_access       (apb_access),
        .in_complete     (apb_complete),
        .in_write        (apb_write_q),
        .in_offset       (apb_offset),
        .in_wdata        (apb_wdata_q),
        .in_strb         (apb_strb_q),
        .out_rdata       (page_rdata[c]),
        .out_error       (page_error[c]),
        .out_hold        (page_hold[c]),
        .in_channel_reset(ch_in_reset[c]),
        .in_boundary     (ch_boundary[c]),
        .in_evt          (ch_evt[c]),
        .in_stat         (ch_stat[c]),
        .out_soft_reset  (ch_soft_reset[c]),
        .out_cfg         (ch_cfg[c]),
        .out_apply       (ch_apply[c]),
        .out_disp        (ch_disp[c]),
        .out_mimo_reinit (ch_mimo_reinit[c]),
        .out_sweep_start (ch_sweep_start[c]),
        .out_irq_event   (page_irq_event[c]),
        .out_irq2_event  (page_irq2_event[c])
    );
  end

  assign page_missing = !global_select && (page_select == '0);

  // ----------------------------------------------------------------------------
  // Response
  // ----------------------------------------------------------------------------
  always_comb begin
    read_data = global_select ? global_rdata : '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      read_data = read_data | page_rdata[c];
    end
  end

  assign prdata  = read_data;
  // The release comes from the synchronizer's own copy flop, which rises at
  // the edge that releases rst_n, so no gate path leads from the reset net to
  // a port
  assign pready  = sync_released && !(|page_hold);
  assign pslverr = apb_complete && (global_error || page_missing || (|page_error));

endmodule
