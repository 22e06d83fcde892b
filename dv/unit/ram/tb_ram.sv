// ============================================================================
// tb_ram.sv
// RAM wrapper testbench at the sizes the design uses
// ============================================================================

module tb_ram #(
    parameter bit COLLISION = 1'b0
);

  localparam int SP_CASES = 8;
  localparam int DUAL_CASES = 7;
  localparam int CASES = SP_CASES + DUAL_CASES;
  localparam int TIMEOUT = 200_000;

  localparam int RESET_CLOCKS = 3;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // The reset asserts one step after time zero, before the first clock edge,
  // so that the wrappers' control flops start from their random values and
  // must be cleared by the reset alone.
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (RESET_CLOCKS) @(negedge clk);
    rst_n = 1'b1;
  end

  logic [CASES-1:0] done;
  int               errors[CASES];
  int               checks[CASES];

  // --------------------------------------------------------------------------
  // Single-port sizes
  // --------------------------------------------------------------------------
  // Capture 64 x 4096, spectrum 1024 x 1024, hold 16 x 768 (large build) and
  // 4 x 768 (small build), a padded width, two small flop arrays, and one
  // macro size without the hold
  tb_ram_sp_case #(
      .DEPTH(64),
      .WIDTH(4096),
      .SEED (11)
  ) u_sp_capture (
      .clk       (clk),
      .rst_n     (rst_n),
      .out_done  (done[0]),
      .out_errors(errors[0]),
      .out_checks(checks[0])
  );

  tb_ram_sp_case #(
      .DEPTH (1024),
      .WIDTH (1024),
      .CYCLES(8000),
      .SEED  (12)
  ) u_sp_spectrum (
      .clk       (clk),
      .rst_n     (rst_n),
      .out_done  (done[1]),
      .out_errors(errors[1]),
      .out_checks(checks[1])
  );

  tb_ram_sp_case #(
      .DEPTH(16),
      .WIDTH(768),
      .SEED (13)
  ) u_sp_hold_large (
      .clk       (clk),
      .rst_n     (rst_n),
      .out_done  (done[2]),
      .out_errors(errors[2]),
      .out_checks(checks[2])
  );

  tb_ram_sp_case #(
      .DEPTH(4),
      .WIDTH(768),
      .SEED (14)
  ) u_sp_hold_small (
      .clk       (clk),
      .rst_n     (rst_n),
      .out_done  (done[3]),
      .out_errors(errors[3]),
      .out_checks(checks[3])
  );

  tb_ram_sp_case #(
      .DEPTH(32),
      .WIDTH(300),
      .SEED (15)
  ) u_sp_padded (
      .clk       (clk),
      .rst_n     (rst_n),
      .out_done  (done[4]),
      .out_errors(errors[4]),
      .out_checks(checks[4])
  );

  tb_ram_sp_case #(
      .DEPTH(512),
      .WIDTH(8),
      .SEED (16)
  ) u_sp_deep_flops (
      .clk       (clk),
      .rst_n     (rst_n),
      .out_done  (done[5]),
      .out_errors(errors[5]),
      .out_checks(checks[5])
  );

  tb_ram_sp_case #(
      .DEPTH(16),
      .WIDTH(32),
      .SEED (17)
  ) u_sp_small (
      .clk       (clk),
      .rst_n     (rst_n),
      .out_done  (done[6]),
      .out_errors(errors[6]),
      .out_checks(checks[6])
  );

  tb_ram_sp_case #(
      .DEPTH (16),
      .WIDTH (768),
      .CYCLES(10000),
      .SEED  (18),
      .HOLD  (1'b0)
  ) u_sp_hold_off (
      .clk       (clk),
      .rst_n     (rst_n),
      .out_done  (done[7]),
      .out_errors(errors[7]),
      .out_checks(checks[7])
  );

  // --------------------------------------------------------------------------
  // 1R1W sizes
  // --------------------------------------------------------------------------
  // Gradient windows 64 x 3840 and outputs 64 x 256, two banks with a padded
  // width, and two small flop arrays
  tb_ram_1r1w_case #(
      .DEPTH    (64),
      .WIDTH    (3840),
      .SEED     (21),
      .COLLISION(COLLISION)
  ) u_dual_window (
      .clk       (clk),
      .rst_n     (rst_n),
      .out_done  (done[8]),
      .out_errors(errors[8]),
      .out_checks(checks[8])
  );

  tb_ram_1r1w_case #(
      .DEPTH(64),
      .WIDTH(256),
      .SEED (22)
  ) u_dual_output (
      .clk       (clk),
      .rst_n     (rst_n),
      .out_done  (done[9]),
      .out_errors(errors[9]),
      .out_checks(checks[9])
  );

  tb_ram_1r1w_case #(
      .DEPTH(128),
      .WIDTH(96),
      .SEED (23)
  ) u_dual_banked (
      .clk       (clk),
      .rst_n     (rst_n),
      .out_done  (done[10]),
      .out_errors(errors[10]),
      .out_checks(checks[10])
  );

  tb_ram_1r1w_case #(
      .DEPTH(64),
      .WIDTH(64),
      .SEED (24)
  ) u_dual_flops (
      .clk       (clk),
      .rst_n     (rst_n),
      .out_done  (done[11]),
      .out_errors(errors[11]),
      .out_checks(checks[11])
  );

  tb_ram_1r1w_case #(
      .DEPTH(8),
      .WIDTH(16),
      .SEED (25)
  ) u_dual_small (
      .clk       (clk),
      .rst_n     (rst_n),
      .out_done  (done[12]),
      .out_errors(errors[12]),
      .out_checks(checks[12])
  );

  // --------------------------------------------------------------------------
  // 1R1W sizes without the hold, as the MIMO gradient delay uses them
  // --------------------------------------------------------------------------
  tb_ram_1r1w_case #(
      .DEPTH (64),
      .WIDTH (3840),
      .CYCLES(6000),
      .SEED  (26),
      .HOLD  (1'b0)
  ) u_dual_window_hold_off (
      .clk       (clk),
      .rst_n     (rst_n),
      .out_done  (done[13]),
      .out_errors(errors[13]),
      .out_checks(checks[13])
  );

  tb_ram_1r1w_case #(
      .DEPTH (64),
      .WIDTH (256),
      .CYCLES(6000),
      .SEED  (27),
      .HOLD  (1'b0)
  ) u_dual_output_hold_off (
      .clk       (clk),
      .rst_n     (rst_n),
      .out_done  (done[14]),
      .out_errors(errors[14]),
      .out_checks(checks[14])
  );

  // --------------------------------------------------------------------------
  // Verdict
  // --------------------------------------------------------------------------
  // Each case must make at least this many checks to count as run. Cases
  // without the hold compare only after a read and run longer for it.
  localparam int MIN_CHECKS = 3000;

  initial begin
    int total_errors;
    int total_checks;
    bit short_run;
    fork
      wait (&done);
      begin
        repeat (TIMEOUT) @(posedge clk);
        $display("tb_ram: FAIL (time-out, done %b)", done);
        $finish;
      end
    join_any
    @(posedge clk);
    total_errors = 0;
    total_checks = 0;
    short_run = 1'b0;
    for (int i = 0; i < CASES; i++) begin
      total_errors += errors[i];
      total_checks += checks[i];
      if (checks[i] < MIN_CHECKS) begin
        short_run = 1'b1;
      end
      $display("tb_ram: case %0d %0d checks %0d errors", i, checks[i], errors[i]);
    end
    if (total_errors == 0 && !short_run) begin
      $display("tb_ram: PASS (%0d checks)", total_checks);
    end else begin
      $error("tb_ram: FAIL (%0d errors in %0d checks)", total_errors, total_checks);
    end
    $finish;
  end

endmodule
