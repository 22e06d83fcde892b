// ============================================================================
// tb_carrier_fec.sv
// Vector-driven testbench for the FEC output framer
// ============================================================================

module tb_carrier_fec;

  import bmj_pkg::*;

  // --------------------------------------------------------------------------
  // Clock, reset and design
  // --------------------------------------------------------------------------
  `include "tb_carrier_fec_ports.svh"

  initial clk = 1'b0;
  always #5 clk = ~clk;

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
              out_pilot[0], out_pilot[1], out_pilot_start[0], out_pilot_start[1], out_pilot_info);
      drive_line();
      in_pilot_info = info_word;
    end
    finish_run();
  end

endmodule
