// ============================================================================
// tb_adc_if.sv
// ADC lane interface unit testbench
// ============================================================================

module tb_adc_if
  import bmj_pkg::*;
#(
    parameter int SAMPLES = LANES
);

  localparam int SIDE_W = $bits(side_t);

  logic                                                clk;
  logic                                                rst_n;
  ch_cfg_t                                             cfg;
  logic    [NUM_ADC_LANES-1:0][SAMPLES-1:0][ADC_W-1:0] in_adc;
  side_t                                               in_side;
  cpx_t    [      SAMPLES-1:0]                         out_x;
  cpx_t    [      SAMPLES-1:0]                         out_y;
  side_t                                               out_side;

  bmj_adc_if #(
      .SAMPLES(SAMPLES)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .in_adc  (in_adc),
      .in_side (in_side),
      .out_x   (out_x),
      .out_y   (out_y),
      .out_side(out_side)
  );

  // Clock, held low while stopped
  logic clk_run;

  initial begin
    clk     = 1'b0;
    clk_run = 1'b1;
  end

  always #5 if (clk_run || clk) clk = ~clk;

  // --------------------------------------------------------------------------
  // File-driven stimulus: R resets, C sets the configuration, D is a word,
  // H holds the reset over the next words while they keep arriving, S stops
  // the clock and asserts the reset while it is stopped
  // --------------------------------------------------------------------------
  initial begin
    string                                             dir;
    string                                             kind;
    int                                                in_file;
    int                                                out_file;
    int                                                code;
    int                                                words;
    int                                                hold_words;
    int                                                pause;
    logic  [       SIDE_W-1:0]                         side_bits;
    logic  [NUM_ADC_LANES-1:0][SAMPLES-1:0][ADC_W-1:0] word;
    logic  [             27:0]                         deskew_bits;
    int                                                dc_en;
    int                                                gain_en;
    int                                                iq_en;
    logic  [              3:0]                         dc_shift;
    logic  [              3:0]                         gain_shift;
    logic  [              3:0]                         iq_shift;
    logic  [             15:0]                         target;

    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir");
    in_file  = $fopen({dir, "/adc_in.txt"}, "r");
    out_file = $fopen({dir, "/adc_out.txt"}, "w");
    if (in_file == 0 || out_file == 0) $fatal(1, "cannot open the vector files");

    cfg        = '0;
    in_adc     = '0;
    in_side    = SIDE_IDLE;
    rst_n      = 1'b0;
    words      = 0;
    hold_words = 0;

    while (!$feof(
        in_file
    )) begin
      code = $fscanf(in_file, "%s", kind);
      if (code != 1) break;
      if (kind == "R") begin
        @(negedge clk);
        rst_n   = 1'b0;
        in_side = SIDE_IDLE;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        $fwrite(out_file, "R\n");
      end else if (kind == "H") begin
        code = $fscanf(in_file, "%d", hold_words);
        if (code != 1) $fatal(1, "bad reset hold line");
      end else if (kind == "S") begin
        // The clock stops low before the edge that takes the last word and
        // restarts with the reset asserted, so that word is taken in reset
        // and an H line after this one holds the reset over more words
        // A pause that is a multiple of the half period would restart the
        // clock in the same time step as its process wakes, a race
        code = $fscanf(in_file, "%d", pause);
        if (code != 1 || pause < 2 || pause % 5 == 0) $fatal(1, "bad clock stop line");
        clk_run = 1'b0;
        #(pause / 2);
        rst_n = 1'b0;
        #(pause - pause / 2);
        clk_run = 1'b1;
      end else if (kind == "C") begin
        code = $fscanf(
            in_file,
            "%h %d %d %d %h %h %h %h",
            deskew_bits,
            dc_en,
            gain_en,
            iq_en,
            dc_shift,
            gain_shift,
            iq_shift,
            target
        );
        if (code != 8) $fatal(1, "bad configuration line");
        for (int lane = 0; lane < NUM_ADC_LANES; lane++) begin
          cfg.deskew[lane] = deskew_bits[7*lane+:7];
        end
        cfg.dc_en       = dc_en[0];
        cfg.gain_en     = gain_en[0];
        cfg.iq_en       = iq_en[0];
        cfg.dc_shift    = dc_shift;
        cfg.gain_shift  = gain_shift;
        cfg.iq_shift    = iq_shift;
        cfg.gain_target = target;
      end else if (kind == "D") begin
        code = $fscanf(in_file, "%h %h", side_bits, word);
        if (code != 2) $fatal(1, "bad data line");
        // Inputs change at the falling edge, and the outputs written with them
        // are the ones the next unit takes at the coming rising edge
        @(negedge clk);
        $fwrite(out_file, "O %09h %h %h\n", out_side, out_x, out_y);
        in_side = side_t'(side_bits);
        in_adc  = word;
        // The reset changes after the outputs are written, so output line t
        // always holds the state after the rising edge before it
        rst_n   = (hold_words == 0);
        if (hold_words > 0) hold_words--;
        words++;
      end else begin
        $fatal(1, "unknown line kind %s", kind);
      end
    end
    $fclose(in_file);
    $fclose(out_file);
    $display("tb_adc_if: %0d words", words);
    $finish;
  end

endmodule
