// ============================================================================
// bmj_regs_tb_reset.sv
// Register block outputs after a reset from unknown state
// ============================================================================

`timescale 1ns / 100ps

module bmj_regs_tb_reset;

  import bmj_pkg::*;

  parameter int NUM_CHANNELS = 4;
  parameter int FFT_POINTS = 1024;
  parameter int DISP_MAX = 50000;
  parameter int LATENCY = 137;

  localparam int HALF_PERIOD = 5;
  localparam int CHANNEL_DELAY = 2;
  localparam int CHECK_CLOCKS = 64;
  localparam logic [11:0] ID_ADDR = 12'h000;

  logic                                       clk;
  logic                                       rst_n;
  logic                                       psel;
  logic                                       penable;
  logic                                       pwrite;
  logic        [            11:0]             paddr;
  logic        [            31:0]             pwdata;
  logic        [             3:0]             pstrb;
  logic        [             2:0]             pprot;
  logic        [            31:0]             prdata;
  logic                                       pready;
  logic                                       pslverr;
  logic                                       irq;
  logic        [NUM_CHANNELS-1:0]             ch_in_reset;
  logic        [NUM_CHANNELS-1:0]             ch_boundary;
  logic        [NUM_CHANNELS-1:0]             ch_soft_reset;
  ch_cfg_t     [NUM_CHANNELS-1:0]             ch_cfg;
  logic        [NUM_CHANNELS-1:0]             ch_apply;
  logic signed [NUM_CHANNELS-1:0][DISP_W-1:0] ch_disp;
  logic        [NUM_CHANNELS-1:0]             ch_mimo_reinit;
  logic        [NUM_CHANNELS-1:0]             ch_sweep_start;
  ch_evt_t     [NUM_CHANNELS-1:0]             ch_evt;
  ch_stat_t    [NUM_CHANNELS-1:0]             ch_stat;

  int                                         errors;

  // ----------------------------------------------------------------------------
  // Design under test
  // ----------------------------------------------------------------------------
  // One signal stands for both last stages of the reset synchronizer
  bmj_apb_regs #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .FFT_POINTS  (FFT_POINTS),
      .DISP_MAX    (DISP_MAX),
      .LATENCY     (LATENCY)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .sync_released (rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq),
      .ch_in_reset   (ch_in_reset),
      .ch_boundary   (ch_boundary),
      .ch_soft_reset (ch_soft_reset),
      .ch_cfg        (ch_cfg),
      .ch_apply      (ch_apply),
      .ch_disp       (ch_disp),
      .ch_mimo_reinit(ch_mimo_reinit),
      .ch_sweep_start(ch_sweep_start),
      .ch_evt        (ch_evt),
      .ch_stat       (ch_stat)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = !clk;
  end

  // ----------------------------------------------------------------------------
  // Control outputs
  // ----------------------------------------------------------------------------
  // Every output but prdata, which the APB defines only in the access phase
  // of a read and which is checked there
  task automatic check_known(string when);
    if ($isunknown(
            {
              pready,
              pslverr,
              irq,
              ch_soft_reset,
              ch_cfg,
              ch_apply,
              ch_disp,
              ch_mimo_reinit,
              ch_sweep_start
            }
        )) begin
      errors++;
      if (errors <= 5) begin
        $display("ERROR %0t: unknown control output %s", $time, when);
        $display(
            "  pready %b pslverr %b irq %b soft_reset %b apply %b mimo_reinit %b sweep_start %b",
            pready, pslverr, irq, ch_soft_reset, ch_apply, ch_mimo_reinit, ch_sweep_start);
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          $display("  ch%0d cfg %h disp %h", c, ch_cfg[c], ch_disp[c]);
        end
      end
    end
  endtask

  // ----------------------------------------------------------------------------
  // Sequence
  // ----------------------------------------------------------------------------
  initial begin
    int reset_clocks;
    int waits;

    if (!$value$plusargs("reset_clocks=%d", reset_clocks)) reset_clocks = 4;
    errors      = 0;

    // Idle inputs, channels held in reset behind the global reset
    rst_n       = (reset_clocks == 0);
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = '0;
    pwdata      = '0;
    pstrb       = '0;
    pprot       = '0;
    ch_in_reset = '1;
    ch_boundary = '0;
    ch_evt      = '0;
    ch_stat     = '0;

    repeat (reset_clocks) @(posedge clk);
    #2;
    rst_n = 1'b1;
    check_known("right after reset release");

    for (int n = 0; n < CHECK_CLOCKS; n++) begin
      @(posedge clk);
      #2;
      if (n == CHANNEL_DELAY) ch_in_reset = '0;
      check_known($sformatf("%0d clocks after reset release", n + 1));
    end

    // First transfer, a read of the identification register
    psel  = 1'b1;
    paddr = ID_ADDR;
    @(posedge clk);
    #2;
    penable = 1'b1;
    waits   = 0;
    @(negedge clk);
    while (pready !== 1'b1 && waits < 16) begin
      check_known("in a wait state of the first transfer");
      waits++;
      @(negedge clk);
    end
    check_known("in the first transfer");
    if (pready !== 1'b1 || $isunknown(prdata) || pslverr !== 1'b0) begin
      errors++;
      $display("ERROR %0t: first read pready %b pslverr %b prdata %h", $time, pready, pslverr,
               prdata);
    end
    @(posedge clk);
    #2;
    psel    = 1'b0;
    penable = 1'b0;
    repeat (4) begin
      @(posedge clk);
      #2;
      check_known("after the first transfer");
    end

    if (errors != 0) begin
      $fatal(1, "register block reset test FAILED: %0d unknown checks", errors);
    end else begin
      $display("register block reset test PASSED: %0d clocks of reset, %0d checked", reset_clocks,
               CHECK_CLOCKS + 5);
    end
    $finish;
  end

endmodule
