// ============================================================================
// tb_dbp.sv
// Backpropagation unit testbench
// ============================================================================

module tb_dbp;

  import bmj_pkg::*;

  parameter int SAMPLES = LANES;

  localparam int SIDE_W = $bits(side_t);
  localparam int CFG_W = $bits(dbp_cfg_t);
  localparam int WATCHDOG_MARGIN = 64;

  logic                   clk;
  logic                   rst_n;
  cpx_t     [SAMPLES-1:0] in_x;
  cpx_t     [SAMPLES-1:0] in_y;
  side_t                  in_side;
  dbp_cfg_t               in_cfg;
  cpx_t     [SAMPLES-1:0] out_x;
  cpx_t     [SAMPLES-1:0] out_y;
  side_t                  out_side;
  logic                   out_sat;

  bmj_dbp #(
      .SAMPLES(SAMPLES)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_x    (in_x),
      .in_y    (in_y),
      .in_side (in_side),
      .in_cfg  (in_cfg),
      .out_x   (out_x),
      .out_y   (out_y),
      .out_side(out_side),
      .out_sat (out_sat)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Cycle watchdog
  // --------------------------------------------------------------------------
  int words_expected;
  longint clocks;

  initial begin
    if (!$value$plusargs("words=%d", words_expected)) $fatal(1, "no +words");
    clocks = 0;
  end

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks > longint'(words_expected + WATCHDOG_MARGIN)) begin
      $fatal(1, "watchdog: %0d clocks for %0d words", clocks, words_expected);
    end
  end

  // --------------------------------------------------------------------------
  // File-driven stimulus, one line per clock word
  // --------------------------------------------------------------------------
  initial begin
    string               dir;
    int                  in_file;
    int                  out_file;
    int                  code;
    int                  words;
    logic  [ SIDE_W-1:0] side_bits;
    logic  [  CFG_W-1:0] cfg_bits;
    logic                rst_bit;
    cpx_t  [SAMPLES-1:0] word_x;
    cpx_t  [SAMPLES-1:0] word_y;

    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir");
    in_file  = $fopen({dir, "/dbp_in.txt"}, "r");
    out_file = $fopen({dir, "/dbp_out.txt"}, "w");
    if (in_file == 0 || out_file == 0) $fatal(1, "cannot open the vector files");

    rst_n   = 1'b0;
    in_x    = '0;
    in_y    = '0;
    in_side = SIDE_IDLE;
    in_cfg  = '0;

    // The record of a line is taken before its inputs are driven, so it holds
    // what the unit drives in the clock that the line is driven in
    words   = 0;
    while (!$feof(
        in_file
    )) begin
      code = $fscanf(in_file, "%h %h %h %h %h\n", side_bits, cfg_bits, rst_bit, word_x, word_y);
      if (code != 5) break;
      @(negedge clk);
      $fwrite(out_file, "%09h %0h %h %h\n", out_side, out_sat, out_x, out_y);
      rst_n   = rst_bit;
      in_x    = word_x;
      in_y    = word_y;
      in_side = side_t'(side_bits);
      in_cfg  = dbp_cfg_t'(cfg_bits);
      words++;
    end
    $fclose(in_file);
    $fclose(out_file);
    if (words != words_expected) begin
      $fatal(1, "read %0d of %0d stimulus lines", words, words_expected);
    end
    $display("tb_dbp: %0d words", words);
    $finish;
  end

endmodule
