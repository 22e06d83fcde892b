// ============================================================================
// tb_mimo_grad_delay.sv
// Gradient delay against a shift-register model
// ============================================================================

module tb_mimo_grad_delay
  import bmj_pkg::*;
  import bmj_mimo_pkg::*;
#(
    parameter int UPDATE_SYMBOLS = GRAD_SYMS
);

  localparam int CLOCKS = 4000;
  localparam int RESET_CLOCKS = 5;
  localparam int CLEAR_PERCENT = 1;  // a tag must live through the 66-word line
  localparam int MIN_DATA_CHECKS = CLOCKS - 5 * WIN_STAGES;

  logic                                     clk;
  logic                                     rst_n;
  logic                                     in_clear;
  grad_tag_t                                in_tag;
  cpx_t      [UPDATE_SYMBOLS-1:0]           in_out_x;
  cpx_t      [UPDATE_SYMBOLS-1:0]           in_out_y;
  cpx_t      [UPDATE_SYMBOLS-1:0][TAPS-1:0] in_window_x;
  cpx_t      [UPDATE_SYMBOLS-1:0][TAPS-1:0] in_window_y;
  grad_tag_t                                out_tag;
  cpx_t      [UPDATE_SYMBOLS-1:0]           out_out_x;
  cpx_t      [UPDATE_SYMBOLS-1:0]           out_out_y;
  cpx_t      [UPDATE_SYMBOLS-1:0][TAPS-1:0] out_window_x;
  cpx_t      [UPDATE_SYMBOLS-1:0][TAPS-1:0] out_window_y;

  bmj_mimo_grad_delay #(
      .UPDATE_SYMBOLS(UPDATE_SYMBOLS)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_clear    (in_clear),
      .in_tag      (in_tag),
      .in_out_x    (in_out_x),
      .in_out_y    (in_out_y),
      .in_window_x (in_window_x),
      .in_window_y (in_window_y),
      .out_tag     (out_tag),
      .out_out_x   (out_out_x),
      .out_out_y   (out_out_y),
      .out_window_x(out_window_x),
      .out_window_y(out_window_y)
  );

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Shift-register model
  // --------------------------------------------------------------------------
  grad_tag_t                                model_tag     [DELAY_TO_ERROR];
  cpx_t      [UPDATE_SYMBOLS-1:0]           model_out_x   [DELAY_TO_ERROR];
  cpx_t      [UPDATE_SYMBOLS-1:0]           model_out_y   [DELAY_TO_ERROR];
  cpx_t      [UPDATE_SYMBOLS-1:0][TAPS-1:0] model_window_x[    WIN_STAGES];
  cpx_t      [UPDATE_SYMBOLS-1:0][TAPS-1:0] model_window_y[    WIN_STAGES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || in_clear) begin
      for (int s = 0; s < DELAY_TO_ERROR; s++) model_tag[s] <= '0;
    end else begin
      model_tag[0] <= in_tag;
      for (int s = 1; s < DELAY_TO_ERROR; s++) model_tag[s] <= model_tag[s-1];
    end
  end

  // Data shifts on every clock, in reset too
  always @(posedge clk) begin
    model_out_x[0]    <= in_out_x;
    model_out_y[0]    <= in_out_y;
    model_window_x[0] <= in_window_x;
    model_window_y[0] <= in_window_y;
    for (int s = 1; s < DELAY_TO_ERROR; s++) begin
      model_out_x[s] <= model_out_x[s-1];
      model_out_y[s] <= model_out_y[s-1];
    end
    for (int s = 1; s < WIN_STAGES; s++) begin
      model_window_x[s] <= model_window_x[s-1];
      model_window_y[s] <= model_window_y[s-1];
    end
  end

  // Active clocks since reset ended
  int age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) age <= 0;
    else age <= age + 1;
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  function automatic cpx_t random_cpx();
    return cpx_t'($urandom());
  endfunction

  task automatic drive_random();
    in_clear = ($urandom_range(99) < CLEAR_PERCENT);
    in_tag   = grad_tag_t'($urandom());
    for (int g = 0; g < UPDATE_SYMBOLS; g++) begin
      in_out_x[g] = random_cpx();
      in_out_y[g] = random_cpx();
      for (int k = 0; k < TAPS; k++) begin
        in_window_x[g][k] = random_cpx();
        in_window_y[g][k] = random_cpx();
      end
    end
  endtask

  // Reset pulses in mid-traffic, one of them a single clock
  function automatic bit reset_at(int clock);
    return (clock >= 1000 && clock < 1003) || clock == 2200 || (clock >= 3100 && clock < 3104);
  endfunction

  // --------------------------------------------------------------------------
  // Compare
  // --------------------------------------------------------------------------
  int errors;
  int tag_checks;
  int tag_live_checks;
  int out_checks;
  int window_checks;

  task automatic compare(int clock);
    if (!rst_n) return;

    tag_checks++;
    if (model_tag[DELAY_TO_ERROR-1] != '0) tag_live_checks++;
    if (out_tag !== model_tag[DELAY_TO_ERROR-1]) begin
      errors++;
      if (errors <= 10)
        $display(
            "tb_mimo_grad_delay: clock %0d tag %h, model %h",
            clock,
            out_tag,
            model_tag[DELAY_TO_ERROR-1]
        );
    end

    // The word that entered in the last clock of reset is the first one held
    if (age >= DELAY_TO_ERROR - 1) begin
      out_checks++;
      if (out_out_x !== model_out_x[DELAY_TO_ERROR-1] ||
          out_out_y !== model_out_y[DELAY_TO_ERROR-1]) begin
        errors++;
        if (errors <= 10) $display("tb_mimo_grad_delay: clock %0d output symbols differ", clock);
      end
    end

    if (age >= WIN_STAGES - 1) begin
      window_checks++;
      if (out_window_x !== model_window_x[WIN_STAGES-1] ||
          out_window_y !== model_window_y[WIN_STAGES-1]) begin
        errors++;
        if (errors <= 10) $display("tb_mimo_grad_delay: clock %0d windows differ", clock);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  initial begin
    errors          = 0;
    tag_checks      = 0;
    tag_live_checks = 0;
    out_checks      = 0;
    window_checks   = 0;
    rst_n           = 1'b1;
    drive_random();
    #0.5 rst_n = 1'b0;

    for (int clock = 0; clock < RESET_CLOCKS + CLOCKS; clock++) begin
      @(negedge clk);
      compare(clock);
      rst_n = !(clock < RESET_CLOCKS || reset_at(clock - RESET_CLOCKS));
      drive_random();
    end

    $display("tb_mimo_grad_delay: %0d tag (%0d nonzero), %0d symbol and %0d window comparisons",
             tag_checks, tag_live_checks, out_checks, window_checks);
    if (errors != 0 || window_checks < MIN_DATA_CHECKS || tag_live_checks < CLOCKS / 4) begin
      $display("tb_mimo_grad_delay: FAIL with %0d errors", errors);
      $fatal(1, "tb_mimo_grad_delay failed");
    end
    $display("tb_mimo_grad_delay: PASS");
    $finish;
  end

endmodule
