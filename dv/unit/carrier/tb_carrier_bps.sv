// ============================================================================
// tb_carrier_bps.sv
// Vector-driven testbench for the phase search
// ============================================================================

module tb_carrier_bps;

  import bmj_pkg::*;

  // --------------------------------------------------------------------------
  // Clock, reset and design
  // --------------------------------------------------------------------------
  logic                                   clk;
  logic                                   rst_n;
  ch_cfg_t                                cfg;
  cpx_t        [      SYMS-1:0]           in_x;
  cpx_t        [      SYMS-1:0]           in_y;
  side_t                                  in_side;
  theta_t      [           1:0][SYMS-1:0] in_phase;
  pilot_info_t [           1:0]           in_pilot_info;
  cpx_t        [      SYMS-1:0]           out_x;
  cpx_t        [      SYMS-1:0]           out_y;
  side_t                                  out_side;
  grad_ret_t                              out_grad;
  logic        [SLIP_CNT_W-1:0]           out_slips;
  pilot_info_t [           1:0]           out_pilot_info;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  bmj_bps u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .in_x          (in_x),
      .in_y          (in_y),
      .in_side       (in_side),
      .in_phase      (in_phase),
      .in_pilot_info (in_pilot_info),
      .out_x         (out_x),
      .out_y         (out_y),
      .out_side      (out_side),
      .out_grad      (out_grad),
      .out_slips     (out_slips),
      .out_pilot_info(out_pilot_info)
  );

  // --------------------------------------------------------------------------
  // Vectors
  // --------------------------------------------------------------------------
  `include "tb_carrier_io.svh"

  assign in_phase      = phase_applied;
  assign in_pilot_info = info_applied;

  theta_t      [1:0][SYMS-1:0] phase_applied;
  pilot_info_t [1:0]           info_applied;

  initial begin
    phase_applied = '0;
    info_applied  = '0;
    open_files();
    reset_dut();
    while (read_line()) begin
      @(negedge clk);
      $fwrite(out_fd, "%h %h %h %h %h %h\n", out_side, out_x, out_y, out_grad, out_slips,
              out_pilot_info);
      drive_line();
      phase_applied = phase_word;
      info_applied  = info_word;
    end
    finish_run();
  end

endmodule
