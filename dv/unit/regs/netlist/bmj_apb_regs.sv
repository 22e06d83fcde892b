// ============================================================================
// bmj_apb_regs.sv
// Register block shell around its synthesized netlist
// ============================================================================

// The netlist module is renamed bmj_apb_regs_gates when it is read, so this
// shell takes the place of the RTL in the testbenches and the bound
// checker. Its parameters must match the build of the netlist.

module bmj_apb_regs #(
    parameter int NUM_CHANNELS = 4,
    parameter int FFT_POINTS   = 1024,
    parameter int DISP_MAX     = 50000,
    parameter int LATENCY      = 0
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      sync_released,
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

  localparam int NUM_COUNTERS = 10;
  localparam int CNT_W = 32;

  // ----------------------------------------------------------------------------
  // Netlist
  // ----------------------------------------------------------------------------
  bmj_apb_regs_gates u_gates (
      .clk           (clk),
      .rst_n         (rst_n),
      .sync_released (sync_released),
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

  // ----------------------------------------------------------------------------
  // Counter preload targets
  // ----------------------------------------------------------------------------
  // The unit testbench forces a count at the RTL's hierarchical name. These
  // variables stand at the same names and are written only by that force.
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_page
    // Labels copy the RTL's instance names, which the testbench's force uses
    // verilog_lint: waive generate-label-prefix
    if (1) begin : u_page
      for (genvar i = 0; i < NUM_COUNTERS; i++) begin : g_counter
        // verilog_lint: waive generate-label-prefix
        if (1) begin : u_counter
          logic [CNT_W-1:0] count_count_q;
        end
      end
    end
  end

  // A change of a target forces the D pins of its netlist flops through the
  // next rising edge, so the count is loaded one clock later than in the
  // RTL. The testbench holds events off around a preload, so the counts
  // match. The list of flops is written from the netlist when it is read.
  `include "bmj_apb_regs_preload.svh"

endmodule
