// ============================================================================
// tb_carrier_fec_reset.sv
// FEC output framer outputs after a reset from unknown state
// ============================================================================

`timescale 1ns / 100ps

module tb_carrier_fec_reset;

  import bmj_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int CHECK_CLOCKS = 32;
  localparam int WORDS = 4;
  localparam int LOG2_POINTS = 10;

  logic                    clk;
  logic                    rst_n;
  ch_cfg_t                 cfg;
  cpx_t    [     SYMS-1:0] in_x;
  cpx_t    [     SYMS-1:0] in_y;
  side_t                   in_side;
  soft_t   [     SYMS-1:0] out_x;
  soft_t   [     SYMS-1:0] out_y;
  logic                    out_frame_valid;
  logic    [SAT_CNT_W-1:0] out_sats;

  int                      errors;
  int                      words_out;

  bmj_fec_framer u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .in_x           (in_x),
      .in_y           (in_y),
      .in_side        (in_side),
      .out_x          (out_x),
      .out_y          (out_y),
      .out_frame_valid(out_frame_valid),
      .out_sats       (out_sats)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = !clk;
  end

  // --------------------------------------------------------------------------
  // Output checks
  // --------------------------------------------------------------------------
  // Frame valid and the saturation count are control, checked every clock.
  // The soft symbols are data, checked in valid words.
  task automatic check_outputs(string when);
    if ($isunknown({out_frame_valid, out_sats})) begin
      errors++;
      if (errors <= 5) begin
        $display("ERROR %0t: unknown control output %s: frame valid %b, saturations %b", $time,
                 when, out_frame_valid, out_sats);
      end
    end
    if (out_frame_valid === 1'b1) begin
      words_out++;
      if ($isunknown({out_x, out_y})) begin
        errors++;
        if (errors <= 5)
          $display("ERROR %0t: unknown soft symbols in a valid word %s", $time, when);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    int reset_clocks;

    if (!$value$plusargs("reset_clocks=%d", reset_clocks)) reset_clocks = 4;
    errors    = 0;
    words_out = 0;

    rst_n     = (reset_clocks == 0);
    cfg       = cfg_reset(LOG2_POINTS);
    in_x      = '0;
    in_y      = '0;
    in_side   = SIDE_IDLE;

    repeat (reset_clocks) @(posedge clk);
    #2;
    rst_n = 1'b1;
    check_outputs("right after reset release");

    for (int n = 0; n < CHECK_CLOCKS; n++) begin
      @(posedge clk);
      #2;
      check_outputs($sformatf("%0d clocks after reset release", n + 1));
    end

    // First words after reset, full scale so that some saturate
    for (int n = 0; n < WORDS + LAT_FEC + 2; n++) begin
      in_side.valid = (n < WORDS);
      for (int i = 0; i < SYMS; i++) begin
        in_x[i].re = (n < WORDS) ? SAMPLE_W'(32767 - 97 * i) : '0;
        in_x[i].im = (n < WORDS) ? SAMPLE_W'(-32768 + 61 * i) : '0;
        in_y[i].re = (n < WORDS) ? SAMPLE_W'(1000 * i) : '0;
        in_y[i].im = (n < WORDS) ? SAMPLE_W'(-1000 * i) : '0;
      end
      @(posedge clk);
      #2;
      check_outputs("in the first words");
    end
    if (words_out != WORDS) begin
      errors++;
      $display("ERROR: %0d valid words out for %0d in", words_out, WORDS);
    end

    if (errors != 0) begin
      $fatal(1, "FEC framer reset test FAILED: %0d checks", errors);
    end
    $display("FEC framer reset test PASSED: %0d clocks of reset, %0d words", reset_clocks,
             words_out);
    $finish;
  end

endmodule
