// ============================================================================
// tb_carrier_foe.sv
// Vector-driven testbench for the frequency-offset unit
// ============================================================================

module tb_carrier_foe;

  import bmj_pkg::*;

  // --------------------------------------------------------------------------
  // Clock, reset and design
  // --------------------------------------------------------------------------
  logic                      clk;
  logic                      rst_n;
  ch_cfg_t                   cfg;
  cpx_t        [   SYMS-1:0] in_x;
  cpx_t        [   SYMS-1:0] in_y;
  side_t                     in_side;
  cpx_t        [   SYMS-1:0] out_x;
  cpx_t        [   SYMS-1:0] out_y;
  side_t                     out_side;
  theta_t      [   SYMS-1:0] out_phase;
  logic signed [PHASE_W-1:0] out_step;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  bmj_foe u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .in_x     (in_x),
      .in_y     (in_y),
      .in_side  (in_side),
      .out_x    (out_x),
      .out_y    (out_y),
      .out_side (out_side),
      .out_phase(out_phase),
      .out_step (out_step)
  );

  // --------------------------------------------------------------------------
  // Vectors
  // --------------------------------------------------------------------------
  `include "tb_carrier_io.svh"

  initial begin
    open_files();
    reset_dut();
    while (read_line()) begin
      @(negedge clk);
      $fwrite(out_fd, "%h %h %h %h %h\n", out_side, out_x, out_y, out_phase, out_step);
      drive_line();
    end
    finish_run();
  end

endmodule
