// ============================================================================
// tb_ram_1r1w_case.sv
// One 1R1W RAM size against a reference model
// ============================================================================

module tb_ram_1r1w_case #(
    parameter int DEPTH     = 64,
    parameter int WIDTH     = 64,
    parameter int CYCLES    = 4000,
    parameter int SEED      = 1,
    parameter bit COLLISION = 1'b0,
    parameter bit HOLD      = 1'b1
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
  logic                 write_enable;
  logic [ADDRESS_W-1:0] write_address;
  logic [    WIDTH-1:0] write_data;
  logic                 read_enable;
  logic [ADDRESS_W-1:0] read_address;
  logic [    WIDTH-1:0] read_data;

  bmj_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .HOLD (HOLD)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_write_enable (write_enable),
      .in_write_address(write_address),
      .in_write_data   (write_data),
      .in_read_enable  (read_enable),
      .in_read_address (read_address),
      .out_read_data   (read_data)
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

  function automatic logic [ADDRESS_W-1:0] random_address();
    if (random_below(2) == 0) begin
      return ADDRESS_W'(random_below(4) * (DEPTH / 4) + random_below(2));
    end
    return ADDRESS_W'(random_below(DEPTH));
  endfunction

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  // All rows are written, then read in order while the write port rewrites
  // the row behind, then random traffic runs on both ports. A read never
  // meets a write of its row, unless COLLISION asks for one to test the
  // checker.
  int errors;
  int cycle;
  int seed_offset;
  int phase_cycles;
  logic [ADDRESS_W-1:0] next_read_address;
  logic [ADDRESS_W-1:0] next_write_address;

  initial begin
    if (!$value$plusargs("seed=%d", seed_offset)) begin
      seed_offset = 0;
    end
    rng_state      = 32'(SEED * 7919 + seed_offset * 104729 + 1);
    write_enable   = 1'b0;
    write_address  = '0;
    write_data     = '0;
    read_enable    = 1'b0;
    read_address   = '0;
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
            $display("tb_ram_1r1w %0dx%0d: cycle %0d read data %h, expected %h", DEPTH, WIDTH,
                     cycle, read_data, expected);
          end
        end
      end

      // Model the operations that this edge takes, read before write
      expected_fresh = read_enable;
      if (read_enable) begin
        expected_known = model.exists(int'(read_address));
        if (expected_known) begin
          expected = model[int'(read_address)];
        end
      end
      if (write_enable) begin
        model[int'(write_address)] = write_data;
      end

      // Next operations
      write_data <= random_word();
      if (cycle < DEPTH) begin
        write_enable  <= 1'b1;
        write_address <= ADDRESS_W'(cycle);
        read_enable   <= 1'b0;
      end else if (cycle < phase_cycles) begin
        read_enable   <= 1'b1;
        read_address  <= ADDRESS_W'(cycle - DEPTH);
        write_enable  <= (cycle > DEPTH);
        write_address <= ADDRESS_W'(cycle - DEPTH - 1);
      end else if (cycle < phase_cycles + CYCLES) begin
        next_read_address  = random_address();
        next_write_address = random_address();
        if (next_write_address == next_read_address && !(COLLISION && cycle == phase_cycles + 50))
        begin
          next_write_address = next_write_address + 1'b1;
        end
        if (COLLISION && cycle == phase_cycles + 50) begin
          next_write_address = next_read_address;
          $display("tb_ram_1r1w %0dx%0d: collision made at cycle %0d", DEPTH, WIDTH, cycle);
        end
        read_enable   <= (random_below(10) < 6) || (COLLISION && cycle == phase_cycles + 50);
        read_address  <= next_read_address;
        write_enable  <= (random_below(10) < 6) || (COLLISION && cycle == phase_cycles + 50);
        write_address <= next_write_address;
      end else begin
        read_enable  <= 1'b0;
        write_enable <= 1'b0;
        out_done     <= 1'b1;
        if (!CHECK_HOLD && unheld == 0) begin
          errors <= errors + 1;
          $display("tb_ram_1r1w %0dx%0d: output held without the hold", DEPTH, WIDTH);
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
        .NAME ("tb_ram_1r1w"),
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_read_valid (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_read      (read_enable),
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
