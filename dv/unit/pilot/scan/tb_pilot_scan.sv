// ============================================================================
// tb_pilot_scan.sv
// Pilot scan against the reference model's results
// ============================================================================

`timescale 1ns / 1ps

module tb_pilot_scan;

  import bmj_pkg::*;
  import bmj_pilot_pkg::*;

  localparam longint WATCHDOG_CLOCKS = 2000000;
  localparam int RESULT_DELAY = SCAN_RESULT_STAGE - 1;
  localparam int DWELL_DELAY = 11;
  localparam int DRAIN_CLOCKS = 20;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  cpx_t [       SYMS-1:0] in_sym = '0;
  logic                   in_valid = 1'b0;
  logic                   in_scan = 1'b0;
  logic                   in_dwell_first = 1'b0;
  logic                   in_dwell_last = 1'b0;
  logic                   in_scan_first = 1'b0;
  logic                   in_scan_last = 1'b0;
  logic [PILOT_IDX_W-1:0] in_position = '0;
  logic [            1:0] in_spacing = '0;
  logic [PILOT_IDX_W-1:0] in_slot = '0;
  logic [PILOT_SEQ_W-1:0] in_seq_x = '0;
  logic [PILOT_SEQ_W-1:0] in_seq_y = '0;
  logic                   out_done;
  logic                   out_pass;
  logic                   out_sequence_id;
  logic [PILOT_IDX_W-1:0] out_shift;
  logic [PILOT_IDX_W-1:0] out_position;

  always #1.5 clk = !clk;

  bmj_pilot_scan u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_sym         (in_sym),
      .in_valid       (in_valid),
      .in_scan        (in_scan),
      .in_dwell_first (in_dwell_first),
      .in_dwell_last  (in_dwell_last),
      .in_scan_first  (in_scan_first),
      .in_scan_last   (in_scan_last),
      .in_position    (in_position),
      .in_spacing     (in_spacing),
      .in_slot        (in_slot),
      .in_seq_x       (in_seq_x),
      .in_seq_y       (in_seq_y),
      .out_done       (out_done),
      .out_pass       (out_pass),
      .out_sequence_id(out_sequence_id),
      .out_shift      (out_shift),
      .out_position   (out_position)
  );

  // --------------------------------------------------------------------------
  // Expected results
  // --------------------------------------------------------------------------
  typedef struct {
    longint clock;
    int     pass;
    int     sequence_id;
    int     shift;
    int     position;
  } scan_result_t;

  typedef struct {
    longint clock;
    longint magnitude;
    longint total;
    int     winner;
  } dwell_result_t;

  scan_result_t  scan_expected      [$];
  dwell_result_t dwell_expected     [$];
  int            errors = 0;
  int            scans_checked = 0;
  int            dwells_checked = 0;
  longint        cycle = 0;
  bit            in_reset = 1'b1;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("tb_pilot_scan: clock %0d: %s", cycle, what);
    end
  endtask

  task automatic read_expected(string path);
    int fd;
    string kind;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_pilot_scan: cannot open %s", path);
    end
    forever begin
      if ($fscanf(fd, "%s", kind) != 1) begin
        $fatal(1, "tb_pilot_scan: %s ends without E", path);
      end
      if (kind == "E") begin
        break;
      end else if (kind == "D") begin
        dwell_result_t item;

        if ($fscanf(
                fd, "%d %h %h %h", item.clock, item.magnitude, item.total, item.winner
            ) != 4) begin
          $fatal(1, "tb_pilot_scan: bad D record in %s", path);
        end
        dwell_expected.push_back(item);
      end else if (kind == "R") begin
        scan_result_t item;

        if ($fscanf(
                fd,
                "%d %d %d %h %h",
                item.clock,
                item.pass,
                item.sequence_id,
                item.shift,
                item.position
            ) != 5) begin
          $fatal(1, "tb_pilot_scan: bad R record in %s", path);
        end
        scan_expected.push_back(item);
      end else begin
        $fatal(1, "tb_pilot_scan: unknown record %s in %s", kind, path);
      end
    end
    $fclose(fd);
  endtask

  // --------------------------------------------------------------------------
  // Output checks, in the middle of each clock
  // --------------------------------------------------------------------------
  // The dwell result is read at the winner tree's output, which the unit
  // document places at stage 12
  task automatic check_outputs();
    if (in_reset) begin
      if (out_done !== 1'b0) begin
        fail("out_done high in reset");
      end
      return;
    end

    if (u_dut.dwell_end_s12 !== 1'b0) begin
      if ((dwell_expected.size() == 0) || (dwell_expected[0].clock + DWELL_DELAY != cycle)) begin
        fail("dwell result that the model does not expect");
      end else begin
        dwell_result_t item;

        item = dwell_expected.pop_front();
        dwells_checked++;
        if ((longint'(u_dut.dwell_mag_s12) != item.magnitude)
            || (longint'(u_dut.dwell_sum_s12) != item.total)
            || (int'(u_dut.dwell_index_s12) != item.winner)) begin
          fail($sformatf(
               "dwell of clock %0d: magnitude %0d sum %0d winner %0d, model %0d %0d %0d",
               item.clock,
               u_dut.dwell_mag_s12,
               u_dut.dwell_sum_s12,
               u_dut.dwell_index_s12,
               item.magnitude,
               item.total,
               item.winner
               ));
        end
      end
    end else if ((dwell_expected.size() != 0) && (dwell_expected[0].clock + DWELL_DELAY == cycle))
    begin
      fail($sformatf("no dwell result for the dwell of clock %0d", dwell_expected[0].clock));
      void'(dwell_expected.pop_front());
    end

    if (out_done !== 1'b0) begin
      if ((scan_expected.size() == 0) || (scan_expected[0].clock + RESULT_DELAY != cycle)) begin
        fail("out_done that the model does not expect");
      end else begin
        scan_result_t item;

        item = scan_expected.pop_front();
        scans_checked++;
        if ((int'(out_pass) != item.pass) || (int'(out_sequence_id) != item.sequence_id)
            || (int'(out_shift) != item.shift) || (int'(out_position) != item.position)) begin
          fail($sformatf(
               "scan ending at clock %0d: pass %0d sequence %0d shift %0d position %0d, model %0d %0d %0d %0d",
               item.clock,
               out_pass,
               out_sequence_id,
               out_shift,
               out_position,
               item.pass,
               item.sequence_id,
               item.shift,
               item.position
               ));
        end
      end
    end else if ((scan_expected.size() != 0) && (scan_expected[0].clock + RESULT_DELAY == cycle))
    begin
      fail($sformatf("no out_done for the scan ending at clock %0d", scan_expected[0].clock));
      void'(scan_expected.pop_front());
    end
  endtask

  // Symbols outside the candidates of a word are random
  task automatic drive_idle_symbols();
    for (int i = 0; i < SYMS; i++) begin
      in_sym[i] = cpx_t'($urandom);
    end
  endtask

  task automatic next_clock();
    @(negedge clk);
    cycle++;
    check_outputs();
  endtask

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  initial begin
    string dir;
    string kind;
    int fd;
    int seed;
    int words = 0;
    bit release_pending = 1'b0;
    logic [1:0] next_spacing = '0;
    logic [PILOT_SEQ_W-1:0] next_seq_x = '0;
    logic [PILOT_SEQ_W-1:0] next_seq_y = '0;

    if (!$value$plusargs("dir=%s", dir)) begin
      $fatal(1, "tb_pilot_scan: +dir=DIR is required");
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    read_expected({dir, "/expected.txt"});
    fd = $fopen({dir, "/stimulus.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "tb_pilot_scan: cannot open %s/stimulus.txt", dir);
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    cycle = -1;

    forever begin
      if ($fscanf(fd, "%s", kind) != 1) begin
        $fatal(1, "tb_pilot_scan: stimulus ends without E");
      end
      if (kind == "E") begin
        break;
      end else if (kind == "C") begin
        if ($fscanf(fd, "%h %h %h", next_spacing, next_seq_x, next_seq_y) != 3) begin
          $fatal(1, "tb_pilot_scan: bad C record");
        end
      end else if (kind == "X") begin
        int cycles;

        if ($fscanf(fd, "%d", cycles) != 1) begin
          $fatal(1, "tb_pilot_scan: bad X record");
        end
        @(negedge clk);
        cycle++;
        rst_n = 1'b0;
        in_scan = 1'b0;
        in_reset = 1'b1;
        #0.1;
        check_outputs();
        for (int k = 1; k < cycles; k++) begin
          next_clock();
        end
        release_pending = 1'b1;
      end else if (kind == "W") begin
        logic [            5:0] flags;
        logic [PILOT_IDX_W-1:0] position;
        logic [PILOT_IDX_W-1:0] slot;
        int                     count;
        cpx_t                   symbol   [4];

        if ($fscanf(fd, "%h %h %h %d", flags, position, slot, count) != 4) begin
          $fatal(1, "tb_pilot_scan: bad W record");
        end
        for (int t = 0; t < count; t++) begin
          if ($fscanf(fd, "%h", symbol[t]) != 1) begin
            $fatal(1, "tb_pilot_scan: bad symbol in W record");
          end
        end

        next_clock();
        if (release_pending) begin
          rst_n = 1'b1;
          in_reset = 1'b0;
          release_pending = 1'b0;
        end
        drive_idle_symbols();
        in_spacing  = next_spacing;
        in_seq_x    = next_seq_x;
        in_seq_y    = next_seq_y;
        in_position = position;
        in_slot     = slot;
        for (int t = 0; t < count; t++) begin
          in_sym[int'(position)+t*(16<<next_spacing)] = symbol[t];
        end
        {in_scan_last, in_scan_first, in_dwell_last, in_dwell_first, in_scan, in_valid} = flags;
        words++;
      end else begin
        $fatal(1, "tb_pilot_scan: unknown record %s", kind);
      end
    end
    $fclose(fd);

    next_clock();
    in_scan = 1'b0;
    repeat (DRAIN_CLOCKS) next_clock();

    if (scan_expected.size() != 0) begin
      fail($sformatf("%0d scan results never came", scan_expected.size()));
    end
    if (dwell_expected.size() != 0) begin
      fail($sformatf("%0d dwell results never came", dwell_expected.size()));
    end
    if ((scans_checked == 0) || (dwells_checked == 0)) begin
      fail("nothing checked");
    end
    $display("tb_pilot_scan: %0d words, %0d scan results, %0d dwell results checked", words,
             scans_checked, dwells_checked);
    if (errors == 0) begin
      $display("tb_pilot_scan: PASS");
    end else begin
      $display("tb_pilot_scan: FAIL (%0d errors)", errors);
    end
    $finish;
  end

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $display("tb_pilot_scan: FAIL (watchdog at %0d clocks)", WATCHDOG_CLOCKS);
    $finish;
  end

endmodule
