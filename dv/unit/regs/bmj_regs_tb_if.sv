// ============================================================================
// bmj_regs_tb_if.sv
// Register block testbench signals
// ============================================================================

`timescale 1ns / 100ps

interface bmj_regs_tb_if #(
    parameter int NUM_CHANNELS = 4
) (
    input logic clk
);

  logic                                                      rst_n;
  logic                                                      psel;
  logic                                                      penable;
  logic                                                      pwrite;
  logic              [            11:0]                      paddr;
  logic              [            31:0]                      pwdata;
  logic              [             3:0]                      pstrb;
  logic              [             2:0]                      pprot;
  logic              [            31:0]                      prdata;
  logic                                                      pready;
  logic                                                      pslverr;
  logic                                                      irq;
  logic              [NUM_CHANNELS-1:0]                      ch_in_reset;
  logic              [NUM_CHANNELS-1:0]                      ch_boundary;
  logic              [NUM_CHANNELS-1:0]                      ch_soft_reset;
  bmj_pkg::ch_cfg_t  [NUM_CHANNELS-1:0]                      ch_cfg;
  logic              [NUM_CHANNELS-1:0]                      ch_apply;
  logic signed       [NUM_CHANNELS-1:0][bmj_pkg::DISP_W-1:0] ch_disp;
  logic              [NUM_CHANNELS-1:0]                      ch_mimo_reinit;
  logic              [NUM_CHANNELS-1:0]                      ch_sweep_start;
  bmj_pkg::ch_evt_t  [NUM_CHANNELS-1:0]                      ch_evt;
  bmj_pkg::ch_stat_t [NUM_CHANNELS-1:0]                      ch_stat;

endinterface
