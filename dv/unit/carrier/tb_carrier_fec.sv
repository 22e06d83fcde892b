// ============================================================================
// tb_carrier_fec.sv
// Vector-driven testbench for the FEC output framer
// ============================================================================

module tb_carrier_fec;

  import bmj_pkg::*;

  // --------------------------------------------------------------------------
  // Clock, reset and design
  // --------------------------------------------------------------------------
  logic                        clk;
  logic                        rst_n;
  ch_cfg_t                     cfg;
  cpx_t        [     SYMS-1:0] in_x;
  cpx_t        [     SYMS-1:0] in_y;
  side_t                       in_side;
  soft_t       [     SYMS-1:0] out_x;
  soft_t       [     SYMS-1:0] out_y;
  logic                        out_frame_valid;
  logic        [SAT_CNT_W-1:0] out_sats;
  logic        [     SYMS-1:0] out_pilot_x;
  logic        [     SYMS-1:0] out_pilot_y;
  logic        [     SYMS-1:0] out_pilot_start_x;
  logic        [     SYMS-1:0] out_pilot_start_y;
  pilot_info_t [          1:0] in_pilot_info;
  pilot_info_t [          1:0] out_pilot_info;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  bmj_fec_framer u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .in_x             (in_x),
      .in_y             (in_y),
      .in_side          (in_side),
      .in_pilot_info    (in_pilot_info),
      .out_x            (out_x),
      .out_y            (out_y),
      .out_frame_valid  (out_frame_valid),
      .out_sats         (out_sats),
      .out_pilot_x      (out_pilot_x),
      .out_pilot_y      (out_pilot_y),
      .out_pilot_start_x(out_pilot_start_x),
      .out_pilot_start_y(out_pilot_start_y),
      .out_pilot_info   (out_pilot_info)
  );

  // --------------------------------------------------------------------------
  // Vectors
  // --------------------------------------------------------------------------
  `include "tb_carrier_io.svh"

  initial begin
    in_pilot_info = '0;
    open_files();
    reset_dut();
    while (read_line()) begin
      @(negedge clk);
      $fwrite(out_fd, "%h %h %h %h %h %h %h %h %h\n", out_frame_valid, out_x, out_y, out_sats,
              out_pilot_x, out_pilot_y, out_pilot_start_x, out_pilot_start_y, out_pilot_info);
      drive_line();
      in_pilot_info = info_word;
    end
    finish_run();
  end

endmodule
