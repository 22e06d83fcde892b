// ============================================================================
// bmj_tb_apb_if.sv
// APB4 port signals and their clocking block
// ============================================================================

interface bmj_tb_apb_if (
    input logic clk
);
  timeunit 1ps; timeprecision 1ps;

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  // Monitor copies of the driven inputs
  logic        psel_mon;
  logic        penable_mon;
  logic        pwrite_mon;
  logic [11:0] paddr_mon;
  logic [31:0] pwdata_mon;
  logic [ 3:0] pstrb_mon;

  assign psel_mon    = psel;
  assign penable_mon = penable;
  assign pwrite_mon  = pwrite;
  assign paddr_mon   = paddr;
  assign pwdata_mon  = pwdata;
  assign pstrb_mon   = pstrb;

  clocking cb @(posedge clk);
    default input #1step output #0;
    output psel;
    output penable;
    output pwrite;
    output paddr;
    output pwdata;
    output pstrb;
    output pprot;
    input prdata;
    input pready;
    input pslverr;
    input psel_mon;
    input penable_mon;
    input pwrite_mon;
    input paddr_mon;
    input pwdata_mon;
    input pstrb_mon;
  endclocking

endinterface
