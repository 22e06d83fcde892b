// ============================================================================
// tb_cd_reset.sv
// Coefficient generator outputs after a reset from unknown state
// ============================================================================

`timescale 1ns / 100ps

module tb_cd_reset;

  import bmj_pkg::*;

  parameter int POINTS = 1024;
  parameter int DISP_MAX = 50000;

  localparam int HALF_PERIOD = 5;
  localparam int BANK_SIZE = POINTS / 2 + 1;
  localparam int WRITES = (BANK_SIZE + bmj_cd_pkg::GEN_LANES - 1) / bmj_cd_pkg::GEN_LANES;
  localparam int RUN_LIMIT = 4 * WRITES;
  localparam int IDLE_CLOCKS = 16;

  logic                                 clk;
  logic                                 rst_n;
  logic                                 in_apply;
  logic signed          [   DISP_W-1:0] in_disp;
  logic                 [CD_EDGE_W-1:0] in_edge;
  bmj_cd_pkg::bank_wr_t                 out_bank;
  logic                                 out_ready;
  logic                                 in_taken;
  logic                                 out_busy;

  int                                   errors;
  int                                   writes;

  bmj_cd_coef #(
      .POINTS  (POINTS),
      .DISP_MAX(DISP_MAX)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_apply (in_apply),
      .in_disp  (in_disp),
      .in_edge  (in_edge),
      .out_bank (out_bank),
      .out_ready(out_ready),
      .in_taken (in_taken),
      .out_busy (out_busy)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = !clk;
  end

  // --------------------------------------------------------------------------
  // Output checks
  // --------------------------------------------------------------------------
  // Ready, busy and the write valid are control, checked every clock. Step,
  // coefficients and dispersion of a write are data, checked when valid.
  task automatic check_outputs(string when);
    if ($isunknown({out_ready, out_busy, out_bank.valid})) begin
      errors++;
      if (errors <= 5) begin
        $display("ERROR %0t: unknown control output %s: ready %b busy %b valid %b", $time, when,
                 out_ready, out_busy, out_bank.valid);
      end
    end
    if (out_bank.valid === 1'b1) begin
      writes++;
      if ($isunknown({out_bank.step, out_bank.data, out_bank.disp})) begin
        errors++;
        if (errors <= 5) $display("ERROR %0t: unknown bank write %s: %h", $time, when, out_bank);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  // Reset leaves a generation pending, so the first bank is written with no
  // APPLY. The multiplier's side takes it once ready.
  initial begin
    int reset_clocks;
    int clocks;

    if (!$value$plusargs("reset_clocks=%d", reset_clocks)) reset_clocks = 4;
    errors   = 0;
    writes   = 0;

    rst_n    = (reset_clocks == 0);
    in_apply = 1'b0;
    in_disp  = '0;
    in_edge  = 10'd308;
    in_taken = 1'b0;

    repeat (reset_clocks) @(posedge clk);
    #2;
    rst_n = 1'b1;
    check_outputs("right after reset release");

    clocks = 0;
    while (out_ready !== 1'b1 && clocks < RUN_LIMIT) begin
      @(posedge clk);
      #2;
      clocks++;
      check_outputs($sformatf("%0d clocks after reset release", clocks));
    end
    if (out_ready !== 1'b1 || writes != WRITES) begin
      errors++;
      $display("ERROR: ready %b after %0d clocks with %0d writes, %0d expected", out_ready, clocks,
               writes, WRITES);
    end

    in_taken = 1'b1;
    @(posedge clk);
    #2;
    in_taken = 1'b0;
    check_outputs("after the bank was taken");
    repeat (IDLE_CLOCKS) begin
      @(posedge clk);
      #2;
      check_outputs("idle after the first bank");
    end
    if (out_busy !== 1'b0) begin
      errors++;
      $display("ERROR: busy %b after the bank was taken", out_busy);
    end

    if (errors != 0) begin
      $fatal(1, "coefficient generator reset test FAILED: %0d checks", errors);
    end
    $display("coefficient generator reset test PASSED: %0d clocks of reset, %0d writes",
             reset_clocks, writes);
    $finish;
  end

endmodule
