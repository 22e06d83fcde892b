// ============================================================================
// tb_ram_sp_case.sv
// One single-port RAM size against a reference model
// ============================================================================

module tb_ram_sp_case #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 256,
    parameter int CYCLES = 4000,
    parameter int SEED   = 1,
    parameter bit HOLD   = 1'b1
) (
    input  logic clk,
    input  logic rst_n,
    output logic out_done,
    output int   out_errors,
    output int   out_checks
);

  localparam int ADDRESS_W = $clog2(DEPTH);
  localparam int WORDS = (WIDTH + 31) / 32;

  // Arrays over 4,096 bits map onto macros, whose output needs the hold
  localparam bit USE_MACROS = (DEPTH * WIDTH) > 4096;
  localparam bit CHECK_HOLD = HOLD || !USE_MACROS;

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------
  logic                 enable;
  logic                 write;
  logic [ADDRESS_W-1:0] address;
  logic [    WIDTH-1:0] write_data;
  logic [    WIDTH-1:0] read_data;

  bmj_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .HOLD (HOLD)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_enable    (enable),
      .in_write     (write),
      .in_address   (address),
      .in_write_data(write_data),
      .out_read_data(read_data)
  );

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  logic [WIDTH-1:0] model          [int];
  logic [WIDTH-1:0] expected;
  bit               expected_known;
  bit               expected_fresh;
  int               unheld;

  // Stimulus generator, xorshift so that every simulator draws the same
  // sequence from a seed
  logic [     31:0] rng_state;

  function automatic logic [31:0] next_random();
    logic [31:0] value;
    value = rng_state;
    value ^= value << 13;
    value ^= value >> 17;
    value ^= value << 5;
    rng_state = value;
    return value;
  endfunction

  function automatic int random_below(int limit);
    return int'(next_random() % 32'(limit));
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WORDS*32-1:0] word;
    for (int i = 0; i < WORDS; i++) begin
      word[i*32+:32] = next_random();
    end
    return word[WIDTH-1:0];
  endfunction

  // Half the random addresses come from a few rows, so that reads meet
  // recent writes
  function automatic logic [ADDRESS_W-1:0] random_address();
    if (random_below(2) == 0) begin
      return ADDRESS_W'(random_below(4) * (DEPTH / 4) + random_below(2));
    end
    return ADDRESS_W'(random_below(DEPTH));
  endfunction

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  // Rows are all written, then all read in order, then random traffic with
  // idle clocks runs. Every clock the output is compared with the last read
  // of the model, so a change without a read is caught too.
  int errors;
  int cycle;
  int seed_offset;
  int phase_cycles;

  initial begin
    if (!$value$plusargs("seed=%d", seed_offset)) begin
      seed_offset = 0;
    end
    rng_state      = 32'(SEED * 7919 + seed_offset * 104729 + 1);
    enable         = 1'b0;
    write          = 1'b0;
    address        = '0;
    write_data     = '0;
    expected       = '0;
    expected_known = 1'b0;
    expected_fresh = 1'b0;
    unheld         = 0;
    out_done       = 1'b0;
    errors         = 0;
    out_checks     = 0;
    cycle          = 0;
    phase_cycles   = 2 * DEPTH;
  end

  always @(posedge clk) begin
    if (!out_done && rst_n) begin
      // Check the output of the last clock. Without the hold only the word
      // after a read is compared, and an idle clock must show the macro's
      // own output at least once.
      if (expected_known && !CHECK_HOLD && !expected_fresh && read_data !== expected) begin
        unheld++;
      end
      if (expected_known && (CHECK_HOLD || expected_fresh)) begin
        out_checks <= out_checks + 1;
        if (read_data !== expected) begin
          errors <= errors + 1;
          if (errors < 5) begin
            $display("tb_ram_sp %0dx%0d: cycle %0d read data %h, expected %h", DEPTH, WIDTH, cycle,
                     read_data, expected);
          end
        end
      end

      // Model the operation that this edge takes
      expected_fresh = enable && !write;
      if (enable && !write) begin
        expected_known = model.exists(int'(address));
        if (expected_known) begin
          expected = model[int'(address)];
        end
      end
      if (enable && write) begin
        model[int'(address)] = write_data;
      end

      // Next operation
      if (cycle < DEPTH) begin
        enable     <= 1'b1;
        write      <= 1'b1;
        address    <= ADDRESS_W'(cycle);
        write_data <= random_word();
      end else if (cycle < phase_cycles) begin
        enable     <= 1'b1;
        write      <= 1'b0;
        address    <= ADDRESS_W'(cycle - DEPTH);
        write_data <= random_word();
      end else if (cycle < phase_cycles + CYCLES) begin
        enable     <= (random_below(10) < 7);
        write      <= (random_below(2) == 1);
        address    <= random_address();
        write_data <= random_word();
      end else begin
        enable   <= 1'b0;
        out_done <= 1'b1;
        if (!CHECK_HOLD && unheld == 0) begin
          errors <= errors + 1;
          $display("tb_ram_sp %0dx%0d: output held without the hold", DEPTH, WIDTH);
        end
      end
      cycle <= cycle + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Read valid of the hold
  // --------------------------------------------------------------------------
  int read_valid_errors;

  if (USE_MACROS && HOLD) begin : g_read_valid
    tb_ram_read_valid #(
        .NAME ("tb_ram_sp"),
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_read_valid (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_read      (enable && !write),
        .in_read_valid(u_dut.g_macros.u_out.g_hold.read_valid_s1),
        .in_done      (out_done),
        .in_cycle     (cycle),
        .out_errors   (read_valid_errors)
    );
  end else begin : g_no_read_valid
    assign read_valid_errors = 0;
  end

  assign out_errors = errors + read_valid_errors;

endmodule
