// ============================================================================
// tb_carrier_bps_reset.sv
// Phase search after resets of every short length
// ============================================================================

module tb_carrier_bps_reset;

  import bmj_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int SYMBOLS = 16;
  localparam int TEST_PHASES = 32;
  localparam int LONG_RESET = 16;
  localparam int ROUNDS = 3;
  localparam int CHECK_CLOCKS = LAT_BPS + LAT_FEC + 24;
  localparam int SYMBOL_SPAN = 6000;
  localparam int SLIP_THRESHOLD = 28;

  // --------------------------------------------------------------------------
  // Clock, stimulus and designs
  // --------------------------------------------------------------------------
  logic                                      clk;
  logic                                      rst_n;
  logic                                      rst_reference_n;
  ch_cfg_t                                   cfg;
  cpx_t        [   SYMBOLS-1:0]              in_x;
  cpx_t        [   SYMBOLS-1:0]              in_y;
  side_t                                     in_side;
  theta_t      [           1:0][SYMBOLS-1:0] in_phase;
  pilot_info_t [           1:0]              in_pilot_info;

  cpx_t        [   SYMBOLS-1:0]              out_x           [2];
  cpx_t        [   SYMBOLS-1:0]              out_y           [2];
  side_t                                     out_side        [2];
  grad_ret_t                                 out_grad        [2];
  logic        [SLIP_CNT_W-1:0]              out_slips       [2];
  pilot_info_t [           1:0]              out_pilot_info  [2];

  int                                        errors;
  int                                        resets;
  int                                        valid_lines;
  int                                        slips_seen;
  int                                        reset_clocks;
  bit                                        checking;
  int                                        since_release;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = !clk;
  end

  // The reference takes a reset long enough to clear every pipeline, and both
  // resets end at the same edge. Words in flight at a reset are discarded, so
  // from the release on the design under test must match the reference.
  bmj_bps #(
      .SYMBOLS    (SYMBOLS),
      .TEST_PHASES(TEST_PHASES)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .in_x          (in_x),
      .in_y          (in_y),
      .in_side       (in_side),
      .in_phase      (in_phase),
      .in_pilot_info (in_pilot_info),
      .out_x         (out_x[0]),
      .out_y         (out_y[0]),
      .out_side      (out_side[0]),
      .out_grad      (out_grad[0]),
      .out_slips     (out_slips[0]),
      .out_pilot_info(out_pilot_info[0])
  );

  bmj_bps #(
      .SYMBOLS    (SYMBOLS),
      .TEST_PHASES(TEST_PHASES)
  ) u_reference (
      .clk           (clk),
      .rst_n         (rst_reference_n),
      .cfg           (cfg),
      .in_x          (in_x),
      .in_y          (in_y),
      .in_side       (in_side),
      .in_phase      (in_phase),
      .in_pilot_info (in_pilot_info),
      .out_x         (out_x[1]),
      .out_y         (out_y[1]),
      .out_side      (out_side[1]),
      .out_grad      (out_grad[1]),
      .out_slips     (out_slips[1]),
      .out_pilot_info(out_pilot_info[1])
  );

  // Random symbols give random estimates, so quarter turns and slips are
  // frequent in every word
  task automatic drive_word();
    logic [31:0] info_bits;
    for (int i = 0; i < SYMBOLS; i++) begin
      in_x[i].re = SAMPLE_W'(int'($urandom_range(0, 2 * SYMBOL_SPAN)) - SYMBOL_SPAN);
      in_x[i].im = SAMPLE_W'(int'($urandom_range(0, 2 * SYMBOL_SPAN)) - SYMBOL_SPAN);
      in_y[i].re = SAMPLE_W'(int'($urandom_range(0, 2 * SYMBOL_SPAN)) - SYMBOL_SPAN);
      in_y[i].im = SAMPLE_W'(int'($urandom_range(0, 2 * SYMBOL_SPAN)) - SYMBOL_SPAN);
      in_phase[0][i] = theta_t'($urandom);
      in_phase[1][i] = theta_t'($urandom);
    end
    // Pilot descriptions with locked words and change flags, so the lock
    // and change rules run across the resets as well
    for (int p = 0; p < 2; p++) begin
      info_bits               = $urandom;
      in_pilot_info[p]        = pilot_info_t'(info_bits[$bits(pilot_info_t)-1:0]);
      in_pilot_info[p].change = ($urandom_range(0, 7) == 0);
    end
    in_side            = SIDE_IDLE;
    in_side.valid      = ($urandom_range(0, 9) != 0);
    in_side.first      = 1'($urandom_range(0, 1));
    in_side.modulation = ($urandom_range(0, 1) != 0) ? MOD_QPSK : MOD_16QAM;
    in_side.mu         = $bits(in_side.mu)'($urandom);
  endtask

  // --------------------------------------------------------------------------
  // Output checks
  // --------------------------------------------------------------------------
  // Data is compared on valid lines, the sideband and slips on every line
  always @(negedge clk) begin
    if (checking && rst_n && rst_reference_n) begin
      since_release++;
      if (since_release <= CHECK_CLOCKS) begin
        if ({out_side[0], out_pilot_info[0]} !== {out_side[1], out_pilot_info[1]}) begin
          errors++;
          if (errors <= 10) begin
            $display(
                "ERROR: sideband or pilot description differs %0d clocks after a %0d-clock reset",
                since_release, reset_clocks);
          end
        end
        if (out_side[1].valid === 1'b1) begin
          valid_lines++;
          if ({out_x[0], out_y[0], out_grad[0]} !== {out_x[1], out_y[1], out_grad[1]}) begin
            errors++;
            if (errors <= 10) begin
              $display("ERROR: valid output differs %0d clocks after a %0d-clock reset",
                       since_release, reset_clocks);
            end
          end
        end
        if (out_slips[0] !== out_slips[1]) begin
          errors++;
          if (errors <= 10) begin
            $display("ERROR: %0d slips against %0d, %0d clocks after a %0d-clock reset",
                     out_slips[0], out_slips[1], since_release, reset_clocks);
          end
        end
        slips_seen += int'(out_slips[1]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  task automatic reset_both(int clocks);
    checking        = 1'b0;
    reset_clocks    = clocks;
    rst_reference_n = 1'b0;
    repeat (LONG_RESET - clocks) begin
      @(negedge clk);
      drive_word();
    end
    rst_n = 1'b0;
    repeat (clocks) begin
      @(negedge clk);
      drive_word();
    end
    rst_n           = 1'b1;
    rst_reference_n = 1'b1;
    resets++;
    since_release = 0;
    checking      = 1'b1;
  endtask

  initial begin
    int gap;

    errors                 = 0;
    resets                 = 0;
    valid_lines            = 0;
    slips_seen             = 0;
    checking               = 1'b0;
    since_release          = 0;
    cfg                    = '0;
    cfg.bps_half_window    = 4'($urandom_range(0, 15));
    cfg.bps_slip_threshold = 8'(SLIP_THRESHOLD);
    drive_word();

    // First reset of one clock, from a random state in each design
    rst_n           = 1'b0;
    rst_reference_n = 1'b0;
    reset_clocks    = 1;
    @(negedge clk);
    drive_word();
    rst_n           = 1'b1;
    rst_reference_n = 1'b1;
    resets++;
    checking = 1'b1;
    repeat (CHECK_CLOCKS) begin
      @(negedge clk);
      drive_word();
    end

    for (int round = 0; round < ROUNDS; round++) begin
      for (int clocks = 1; clocks < LONG_RESET; clocks++) begin
        gap = CHECK_CLOCKS + int'($urandom_range(0, 16));
        reset_both(clocks);
        repeat (gap) begin
          @(negedge clk);
          drive_word();
        end
      end
    end

    if (valid_lines == 0 || slips_seen == 0) begin
      errors++;
      $display("ERROR: %0d valid lines and %0d slips compared, the stimulus exercised nothing",
               valid_lines, slips_seen);
    end
    if (errors != 0) begin
      $fatal(1, "bps reset check FAILED: %0d mismatches", errors);
    end
    $display("bps reset check PASSED: window %0d, %0d resets, %0d valid lines, %0d slips",
             cfg.bps_half_window, resets, valid_lines, slips_seen);
    $finish;
  end

endmodule
