// ============================================================================
// tb_farrow.sv
// Farrow interpolator unit testbench
// ============================================================================

module tb_farrow;

  import bmj_pkg::*;

  localparam int SIDE_W = $bits(side_t);

  logic                clk;
  logic                rst_n;
  ch_cfg_t             cfg;
  cpx_t    [LANES-1:0] in_x;
  cpx_t    [LANES-1:0] in_y;
  side_t               in_side;
  cpx_t    [LANES-1:0] out_x;
  cpx_t    [LANES-1:0] out_y;
  side_t               out_side;
  logic                out_clamp;

  bmj_farrow dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .in_x     (in_x),
      .in_y     (in_y),
      .in_side  (in_side),
      .out_x    (out_x),
      .out_y    (out_y),
      .out_side (out_side),
      .out_clamp(out_clamp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // File-driven stimulus, one line per clock word
  // --------------------------------------------------------------------------
  initial begin
    string              dir;
    int                 in_file;
    int                 out_file;
    int                 code;
    int                 words;
    logic  [SIDE_W-1:0] side_bits;
    logic  [      12:0] cfg_bits;
    cpx_t  [ LANES-1:0] word_x;
    cpx_t  [ LANES-1:0] word_y;

    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir");
    in_file  = $fopen({dir, "/farrow_in.txt"}, "r");
    out_file = $fopen({dir, "/farrow_out.txt"}, "w");
    if (in_file == 0 || out_file == 0) $fatal(1, "cannot open the vector files");

    cfg     = '0;
    in_x    = '0;
    in_y    = '0;
    in_side = SIDE_IDLE;
    rst_n   = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Inputs change at the falling edge, and the outputs written with them are
    // the ones the next unit takes at the coming rising edge
    words = 0;
    while (!$feof(
        in_file
    )) begin
      code = $fscanf(in_file, "%h %h %h %h\n", side_bits, cfg_bits, word_x, word_y);
      if (code != 4) break;
      @(negedge clk);
      in_x                = word_x;
      in_y                = word_y;
      in_side             = side_t'(side_bits);
      cfg.farrow_force_en = cfg_bits[12];
      cfg.farrow_force_mu = cfg_bits[11:0];
      $fwrite(out_file, "%09h %0d %h %h\n", out_side, out_clamp, out_x, out_y);
      words++;
    end
    $fclose(in_file);
    $fclose(out_file);
    $display("tb_farrow: %0d words", words);
    $finish;
  end

endmodule
