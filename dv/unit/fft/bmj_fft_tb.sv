// ============================================================================
// bmj_fft_tb.sv
// FFT, framer and discard unit testbench top
// ============================================================================

module bmj_fft_tb;

  localparam int NUM_UNITS = 4;
  localparam int NUM_CHAINS = 2;

  logic  clk;
  logic  rst_n;
  logic  start;
  string directory;
  logic  [NUM_UNITS-1:0] unit_done;
  int    unit_errors [NUM_UNITS];
  logic  [NUM_CHAINS-1:0] chain_done;
  int    chain_errors [NUM_CHAINS];
  int    total_errors;
  int    timeout;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("dir=%s", directory)) begin
      directory = ".";
    end
    if (!$value$plusargs("timeout=%d", timeout)) begin
      timeout = 200000;
    end
    // Players drive on the falling edge and recorders sample on the rising
    // edge, so both controls change between edges.
    // The reset falls after time 0, so every asynchronous reset sees an edge
    // before the first clock
    rst_n = 1'b1;
    start = 1'b0;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #2 start = 1'b1;
  end

  // ----------------------------------------------------------------------------
  // Sizes
  // ----------------------------------------------------------------------------
  bmj_fft_tb_unit #(
      .POINTS(256),
      .LANES (256)
  ) u_unit_256_256 (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .directory(directory),
      .done     (unit_done[0]),
      .errors   (unit_errors[0])
  );

  bmj_fft_tb_unit #(
      .POINTS(1024),
      .LANES (256)
  ) u_unit_1024_256 (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .directory(directory),
      .done     (unit_done[1]),
      .errors   (unit_errors[1])
  );

  bmj_fft_tb_unit #(
      .POINTS(1024),
      .LANES (32)
  ) u_unit_1024_32 (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .directory(directory),
      .done     (unit_done[2]),
      .errors   (unit_errors[2])
  );

  bmj_fft_tb_unit #(
      .POINTS(256),
      .LANES (32)
  ) u_unit_256_32 (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .directory(directory),
      .done     (unit_done[3]),
      .errors   (unit_errors[3])
  );

  bmj_fft_tb_chain #(
      .POINTS(256)
  ) u_chain_256 (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .directory(directory),
      .done     (chain_done[0]),
      .errors   (chain_errors[0])
  );

  bmj_fft_tb_chain #(
      .POINTS(1024)
  ) u_chain_1024 (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .directory(directory),
      .done     (chain_done[1]),
      .errors   (chain_errors[1])
  );

  // ----------------------------------------------------------------------------
  // End of test
  // ----------------------------------------------------------------------------
  initial begin
    wait (start);
    fork
      begin
        wait ((&unit_done) && (&chain_done));
      end
      begin
        repeat (timeout) @(posedge clk);
        $error("timeout after %0d clocks", timeout);
      end
    join_any
    total_errors = 0;
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      total_errors += unit_errors[unit];
    end
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      total_errors += chain_errors[chain];
    end
    if (!((&unit_done) && (&chain_done))) begin
      total_errors++;
    end
    $display("SIM marks and flags: %0d errors", total_errors);
    if (total_errors != 0) begin
      $error("simulation checks failed");
    end
    $finish;
  end

endmodule
