// ============================================================================
// bmj_tb_port_if.sv
// Datapath, reset and synthesizer ports of the top
// ============================================================================

interface bmj_tb_port_if
  import bmj_pkg::*;
(
    input logic clk
);
  timeunit 1ps; timeprecision 1ps;

  // Sized for the largest build, so one virtual interface type serves both
  logic                                                  rst_n;
  logic  [NUM_CHANNELS_MAX-1:0]                          ch_rst_n;
  logic  [NUM_CHANNELS_MAX-1:0][        3:0][127:0][7:0] adc_data;
  logic  [NUM_CHANNELS_MAX-1:0][        3:0]             adc_valid;
  soft_t [NUM_CHANNELS_MAX-1:0][   SYMS-1:0]             fec_x;
  soft_t [NUM_CHANNELS_MAX-1:0][   SYMS-1:0]             fec_y;
  logic  [NUM_CHANNELS_MAX-1:0]                          fec_frame_valid;
  logic  [NUM_CHANNELS_MAX-1:0][SYNTH_W-1:0]             synth_word;
  logic  [NUM_CHANNELS_MAX-1:0][   SYMS-1:0]             fec_pilot_x;
  logic  [NUM_CHANNELS_MAX-1:0][   SYMS-1:0]             fec_pilot_y;
  logic  [NUM_CHANNELS_MAX-1:0][   SYMS-1:0]             fec_pilot_start_x;
  logic  [NUM_CHANNELS_MAX-1:0][   SYMS-1:0]             fec_pilot_start_y;
  logic                                                  irq;

  // Monitor copies of the driven inputs
  logic                                                  rst_n_mon;
  logic  [NUM_CHANNELS_MAX-1:0]                          ch_rst_n_mon;
  logic  [NUM_CHANNELS_MAX-1:0][        3:0]             adc_valid_mon;

  assign rst_n_mon     = rst_n;
  assign ch_rst_n_mon  = ch_rst_n;
  assign adc_valid_mon = adc_valid;

  clocking cb @(posedge clk);
    default input #1step output #0;
    output rst_n;
    output ch_rst_n;
    output adc_data;
    output adc_valid;
    input fec_x;
    input fec_y;
    input fec_frame_valid;
    input synth_word;
    input fec_pilot_x;
    input fec_pilot_y;
    input fec_pilot_start_x;
    input fec_pilot_start_y;
    input irq;
    input rst_n_mon;
    input ch_rst_n_mon;
    input adc_valid_mon;
  endclocking

endinterface
