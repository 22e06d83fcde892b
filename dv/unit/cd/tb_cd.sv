// ============================================================================
// tb_cd.sv
// Coefficient generator and multiplier unit testbench
// ============================================================================

module tb_cd;

  import bmj_pkg::*;

  parameter int POINTS = 256;
  parameter int DISP_MAX = 12000;
  parameter int SEED = 1;

  // --------------------------------------------------------------------------
  // Figures from the specification
  // --------------------------------------------------------------------------
  localparam int BLOCK_CLOCKS = POINTS / FFT_LANES;
  localparam int BANK_SIZE = POINTS / 2 + 1;
  localparam int GEN_CLOCKS = (BANK_SIZE + 7) / 8 + 7;
  localparam int LATENCY = LAT_CD_MULT;
  localparam real COEF_ERROR = 9.0e-4;  // largest |c - exact|, one is 1.0
  localparam real ROUND_ERROR = 0.75;  // output rounding, LSB
  localparam int UNITY = 32'h7fff_ffff;
  localparam int ONE = 16384;
  localparam int MAX_DISPS = 64;
  localparam int HISTORY = 16;
  localparam int Y_RANGE = 16000;
  localparam int EDGE_RESET = 308;
  localparam int EDGE_LOW = 128;
  localparam int EDGE_HIGH = 512;
  localparam int KEY_SCALE = 1024;

  // --------------------------------------------------------------------------
  // Model tables
  // --------------------------------------------------------------------------
  int    disp_count;
  int    disp_list  [MAX_DISPS];
  int    edge_list  [MAX_DISPS];
  real   coef_re    [MAX_DISPS] [BANK_SIZE];
  real   coef_im    [MAX_DISPS] [BANK_SIZE];
  int    entry_of   [   POINTS];
  string table_dir;
  string out_dir;
  int    bank_file;
  int    mult_file;
  int    errors;

  function automatic int disp_index(int setting);
    for (int i = 0; i < disp_count; i++) begin
      if (setting_of(disp_list[i], edge_list[i]) == setting) return i;
    end
    return -1;
  endfunction

  function automatic int clamp(int disp);
    if (disp > DISP_MAX) return DISP_MAX;
    if (disp < -DISP_MAX) return -DISP_MAX;
    return disp;
  endfunction

  // A setting is the clamped dispersion and the band edge entry in one key
  function automatic int setting_of(int disp, int band);
    int limited;
    limited = band < EDGE_LOW ? EDGE_LOW : (band > EDGE_HIGH ? EDGE_HIGH : band);
    return clamp(disp) * KEY_SCALE + limited * POINTS / 1024;
  endfunction

  function automatic int disp_of(int setting);
    return setting >>> $clog2(KEY_SCALE);
  endfunction

  function automatic int entry_of_edge(int setting);
    return setting & (KEY_SCALE - 1);
  endfunction

  task automatic load_tables();
    int fd;
    int code;
    fd = $fopen({table_dir, "/disp_list.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open disp_list.txt");
    code = $fscanf(fd, "%d", disp_count);
    if (code != 1 || disp_count > MAX_DISPS) $fatal(1, "bad disp_list.txt");
    for (int i = 0; i < disp_count; i++) begin
      code = $fscanf(fd, "%d %d", disp_list[i], edge_list[i]);
      if (code != 2) $fatal(1, "short disp_list.txt");
    end
    $fclose(fd);

    fd = $fopen({table_dir, "/coef_table.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open coef_table.txt");
    for (int i = 0; i < disp_count; i++) begin
      for (int m = 0; m < BANK_SIZE; m++) begin
        code = $fscanf(fd, "%f %f", coef_re[i][m], coef_im[i][m]);
        if (code != 2) $fatal(1, "short coef_table.txt");
      end
    end
    $fclose(fd);

    fd = $fopen({table_dir, "/bank_map.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open bank_map.txt");
    for (int p = 0; p < POINTS; p++) begin
      code = $fscanf(fd, "%d", entry_of[p]);
      if (code != 1) $fatal(1, "short bank_map.txt");
    end
    $fclose(fd);
  endtask

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  logic                                 clk;
  logic                                 rst_n;
  logic                                 in_apply;
  logic signed          [   DISP_W-1:0] in_disp;
  logic                 [          9:0] in_edge;
  logic                                 in_valid;
  logic                                 in_first;
  cpx_t                 [FFT_LANES-1:0] in_x;
  cpx_t                 [FFT_LANES-1:0] in_y;
  logic                                 out_valid;
  logic                                 out_first;
  cpx_t                 [FFT_LANES-1:0] out_x;
  cpx_t                 [FFT_LANES-1:0] out_y;
  logic                                 out_bank_valid;
  logic signed          [   DISP_W-1:0] out_disp_active;
  logic                                 out_bank_swap;
  logic                                 out_busy;
  bmj_cd_pkg::bank_wr_t                 coef_mult_bank;
  logic                                 coef_mult_ready;
  logic                                 mult_coef_taken;

  bmj_cd_coef #(
      .POINTS  (POINTS),
      .DISP_MAX(DISP_MAX)
  ) u_coef (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_apply (in_apply),
      .in_disp  (in_disp),
      .in_edge  (in_edge),
      .out_bank (coef_mult_bank),
      .out_ready(coef_mult_ready),
      .in_taken (mult_coef_taken),
      .out_busy (out_busy)
  );

  bmj_cd_mult #(
      .POINTS(POINTS)
  ) u_mult (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_bank        (coef_mult_bank),
      .in_ready       (coef_mult_ready),
      .out_taken      (mult_coef_taken),
      .in_valid       (in_valid),
      .in_first       (in_first),
      .in_x           (in_x),
      .in_y           (in_y),
      .out_valid      (out_valid),
      .out_first      (out_first),
      .out_x          (out_x),
      .out_y          (out_y),
      .out_bank_valid (out_bank_valid),
      .out_disp_active(out_disp_active),
      .out_bank_swap  (out_bank_swap)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Reference model of the APPLY rules
  // --------------------------------------------------------------------------
  typedef enum int {
    MODEL_IDLE,
    MODEL_RUN,
    MODEL_WAIT
  } model_state_e;

  model_state_e model_state;
  int           model_start_edge;
  int           model_gen_value;
  int           model_wait_value;
  bit           model_pending;
  bit           model_held;
  int           model_held_value;
  int           model_active;
  int           model_block_setting;
  bit           model_first_prev;
  int           edge_count;
  int           last_reset_edge;
  int           swap_count;

  typedef struct {
    bit flushed;
    bit valid;
    bit first;
    bit swap;
    int setting;
    int position;
    cpx_t [FFT_LANES-1:0] y;
  } record_t;

  record_t history        [HISTORY];
  int      drive_position;

  task automatic model_edge(int edge_index, output bit swap);
    bit taken;
    bit start;
    int start_value;

    taken = model_first_prev && (model_state == MODEL_WAIT);
    if (taken) begin
      model_active = model_wait_value;
      swap_count++;
    end

    start = 1'b0;
    unique case (model_state)
      MODEL_IDLE: start = in_apply || model_pending;
      MODEL_RUN:  start = in_apply;
      default: begin
        start = taken && (in_apply || model_pending);
        if (in_apply && !taken) begin
          model_pending    = 1'b1;
          model_held       = 1'b1;
          model_held_value = setting_of(int'(in_disp), int'(in_edge));
        end
      end
    endcase

    if (start) begin
      start_value = (!in_apply && model_held) ? model_held_value :
          setting_of(int'(in_disp), int'(in_edge));
      model_gen_value = start_value;
      model_start_edge = edge_index;
      model_state = MODEL_RUN;
      model_pending = 1'b0;
      model_held = 1'b0;
    end else if (model_state == MODEL_RUN && edge_index == model_start_edge + GEN_CLOCKS) begin
      model_state      = MODEL_WAIT;
      model_wait_value = model_gen_value;
    end else if (model_state == MODEL_WAIT && taken) begin
      model_state = MODEL_IDLE;
    end

    swap = 1'b0;
    if (in_first) begin
      if (model_state == MODEL_WAIT) begin
        model_block_setting = model_wait_value;
        swap                = 1'b1;
      end else begin
        model_block_setting = model_active;
      end
    end
    model_first_prev = in_first;
  endtask

  task automatic model_reset();
    model_state         = MODEL_IDLE;
    model_pending       = 1'b1;
    model_held          = 1'b0;
    model_active        = UNITY;
    model_first_prev    = 1'b0;
    model_block_setting = UNITY;
  endtask

  // --------------------------------------------------------------------------
  // Output checks
  // --------------------------------------------------------------------------
  int candidates[$];
  int bank_words;
  int bank_setting;
  int bank_seen[BANK_SIZE];
  cpx_t bank_value[BANK_SIZE];
  int words_checked;
  int blocks_started;
  int out_block_setting;
  real worst_x;
  real worst_y;

  function automatic real lane_error_x(int index, int m, cpx_t value);
    real dre;
    real dim;
    dre = real'(value.re) - coef_re[index][m];
    dim = real'(value.im) - coef_im[index][m];
    return $sqrt(dre * dre + dim * dim);
  endfunction

  // True when every lane of the X word matches the setting
  function automatic bit word_matches(int setting, int position);
    int index;
    if (setting == UNITY) begin
      for (int l = 0; l < FFT_LANES; l++) begin
        if (out_x[l] != in_x[l]) return 1'b0;
      end
      return 1'b1;
    end
    index = disp_index(setting);
    for (int l = 0; l < FFT_LANES; l++) begin
      if (lane_error_x(index, entry_of[position*FFT_LANES+l], out_x[l]) > COEF_ERROR * ONE) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR edge %0d: %s", edge_count, message);
  endtask

  task automatic check_word(record_t r);
    int  index;
    real error;
    real expect_re;
    real expect_im;
    real magnitude;
    int  y_re;
    int  y_im;
    int  out_re;
    int  out_im;

    if (r.flushed) begin
      if (out_valid || out_first || out_bank_swap) fail("control output from a flushed word");
      out_block_setting = UNITY;
      return;
    end

    if (out_valid !== r.valid) fail("out_valid differs from in_valid five clocks earlier");
    if (out_first !== r.first) fail("out_first differs from in_first five clocks earlier");
    if (out_bank_swap !== r.swap) begin
      fail($sformatf("out_bank_swap %0b, model %0b", out_bank_swap, r.swap));
    end
    if (out_bank_swap && !out_first) fail("bank swap away from a block boundary");

    if (r.first) out_block_setting = r.setting;
    if (r.setting != out_block_setting) fail("model setting changed inside a block");

    // Status of the bank in use
    if (r.setting == UNITY) begin
      if (out_bank_valid !== 1'b0) fail("bank valid while the model passes data through");
    end else begin
      if (out_bank_valid !== 1'b1) fail("bank invalid while the model has a bank");
      if (int'(out_disp_active) != disp_of(r.setting)) begin
        fail($sformatf("disp_active %0d, model %0d", out_disp_active, disp_of(r.setting)));
      end
    end

    words_checked++;

    // Data against the expected setting
    if (r.setting == UNITY) begin
      for (int l = 0; l < FFT_LANES; l++) begin
        if (out_x[l] != in_x[l] || out_y[l] != r.y[l]) begin
          fail($sformatf(
               "pass-through lane %0d: out %h/%h in %h/%h", l, out_x[l], out_y[l], in_x[l], r.y[l]
               ));
          break;
        end
      end
    end else begin
      index = disp_index(r.setting);
      if (index < 0) $fatal(1, "setting %0d has no model table", r.setting);
      for (int l = 0; l < FFT_LANES; l++) begin
        int m;
        m     = entry_of[r.position*FFT_LANES+l];
        error = lane_error_x(index, m, out_x[l]);
        if (error > worst_x) worst_x = error;
        if (error > COEF_ERROR * ONE) begin
          fail($sformatf("D %0d entry %0d: X error %f LSB", disp_of(r.setting), m, error));
        end
        y_re = r.y[l].re;
        y_im = r.y[l].im;
        expect_re = (y_re * coef_re[index][m] - y_im * coef_im[index][m]) / ONE;
        expect_im = (y_re * coef_im[index][m] + y_im * coef_re[index][m]) / ONE;
        magnitude = $sqrt(real'(y_re) ** 2 + real'(y_im) ** 2);
        error =
            $sqrt((real'(out_y[l].re) - expect_re) ** 2 + (real'(out_y[l].im) - expect_im) ** 2);
        if (error > worst_y) worst_y = error;
        if (error > magnitude * COEF_ERROR + ROUND_ERROR) begin
          fail($sformatf("D %0d entry %0d: Y error %f LSB", disp_of(r.setting), m, error));
        end
      end
    end

    // No other setting of the scenario explains the word. Zero dispersion
    // and pass-through are alike, and so are two edges at one dispersion
    // wherever the word holds no entry between them; the bank dump tells
    // those apart.
    foreach (candidates[i]) begin
      int other;
      other = candidates[i];
      if (other == r.setting) continue;
      if (other == UNITY && disp_of(r.setting) == 0) continue;
      if (r.setting == UNITY && disp_of(other) == 0) continue;
      if (other != UNITY && r.setting != UNITY && disp_of(other) == disp_of(r.setting)) continue;
      if (word_matches(other, r.position)) begin
        fail($sformatf("word also matches setting %0d (expected %0d)", other, r.setting));
      end
    end

    // Collect the first block of every bank for the model's error figures
    if (r.first && r.swap) begin
      bank_words   = BLOCK_CLOCKS;
      bank_setting = r.setting;
      foreach (bank_seen[m]) bank_seen[m] = 0;
    end
    if (bank_words > 0) begin
      for (int l = 0; l < FFT_LANES; l++) begin
        int m;
        m = entry_of[r.position*FFT_LANES+l];
        if (bank_seen[m] != 0 && bank_value[m] != out_x[l]) begin
          fail($sformatf("entry %0d read twice with different values", m));
        end
        bank_seen[m] = 1;
        bank_value[m] = out_x[l];
        y_re = r.y[l].re;
        y_im = r.y[l].im;
        out_re = out_y[l].re;
        out_im = out_y[l].im;
        $fwrite(mult_file, "%0d %0d %0d %0d %0d %0d %0d\n", disp_of(r.setting), entry_of_edge(
                r.setting), m, y_re, y_im, out_re, out_im);
      end
      bank_words--;
      if (bank_words == 0) begin
        $fwrite(bank_file, "%0d %0d", disp_of(bank_setting), entry_of_edge(bank_setting));
        for (int m = 0; m < BANK_SIZE; m++) begin
          if (bank_seen[m] == 0) fail($sformatf("entry %0d never read", m));
          out_re = bank_value[m].re;
          out_im = bank_value[m].im;
          $fwrite(bank_file, " %0d %0d", out_re, out_im);
        end
        $fwrite(bank_file, "\n");
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Edge process: check the output word, then step the model
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    record_t r;
    bit swap;
    edge_count++;

    if (!rst_n) last_reset_edge = edge_count;

    // Outputs seen now belong to the word sampled LATENCY edges ago
    if (edge_count > LATENCY) begin
      r = history[(edge_count-LATENCY)%HISTORY];
      if (last_reset_edge > edge_count - LATENCY) r.flushed = 1'b1;
      check_word(r);
    end

    r.flushed  = !rst_n;
    r.valid    = in_valid;
    r.first    = in_first;
    r.y        = in_y;
    r.position = drive_position;
    if (rst_n) begin
      model_edge(edge_count, swap);
      r.swap    = swap;
      r.setting = model_block_setting;
    end else begin
      model_reset();
      r.swap    = 1'b0;
      r.setting = UNITY;
    end
    history[edge_count%HISTORY] = r;
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  int phase;
  int last_applied;
  int apply_count;

  // Next input word, driven away from the sampling edge
  task automatic tick();
    @(negedge clk);
    in_apply       = 1'b0;
    in_first       = (phase == 0);
    drive_position = phase;
    phase          = (phase + 1) % BLOCK_CLOCKS;
    in_valid       = ($urandom_range(9) != 0);
    for (int l = 0; l < FFT_LANES; l++) begin
      in_y[l].re = 16'($signed($urandom_range(2 * Y_RANGE)) - Y_RANGE);
      in_y[l].im = 16'($signed($urandom_range(2 * Y_RANGE)) - Y_RANGE);
    end
  endtask

  task automatic ticks(int count);
    repeat (count) tick();
  endtask

  // APPLY of one dispersion and band edge
  task automatic apply_value(int disp, int band);
    in_apply = 1'b1;
    in_disp = DISP_W'(disp);
    in_edge = 10'(band);
    last_applied = setting_of(disp, band);
    candidates.push_back(last_applied);
    apply_count++;
  endtask

  // APPLY sampled with the word of block position 'position'
  task automatic apply_at(int position, int index);
    while (phase != position) tick();
    tick();
    apply_value(disp_list[index], edge_list[index]);
  endtask

  task automatic apply_next(int index);
    tick();
    apply_value(disp_list[index], edge_list[index]);
  endtask

  // Wait for the last value to become active, then check it
  task automatic settle(string name);
    int guard;
    guard = 0;
    tick();
    while (out_busy && guard < 4 * GEN_CLOCKS + 8 * BLOCK_CLOCKS) begin
      tick();
      guard++;
    end
    if (out_busy) fail({name, ": generation never finished"});
    ticks(LATENCY + 2 * BLOCK_CLOCKS + 2);
    if (!out_bank_valid || int'(out_disp_active) != disp_of(last_applied)) begin
      fail($sformatf(
           "%s: active %0d valid %0b, last applied %0d",
           name,
           out_disp_active,
           out_bank_valid,
           disp_of(
               last_applied
           )
           ));
    end
    candidates.delete();
    candidates.push_back(UNITY);
    candidates.push_back(last_applied);
  endtask

  task automatic reset_for(int clocks, int index);
    @(negedge clk);
    rst_n = 1'b0;
    ticks(clocks);
    in_disp = DISP_W'(disp_list[index]);
    in_edge = 10'(edge_list[index]);
    tick();
    rst_n = 1'b1;
    last_applied = setting_of(disp_list[index], edge_list[index]);
    candidates.delete();
    candidates.push_back(UNITY);
    candidates.push_back(last_applied);
  endtask

  int gen_window_low;
  int gen_window_high;
  int index_a;
  int index_b;
  int unity_words;

  initial begin
    errors            = 0;
    edge_count        = 0;
    last_reset_edge   = 0;
    phase             = 0;
    worst_x           = 0.0;
    worst_y           = 0.0;
    bank_words        = 0;
    swap_count        = 0;
    apply_count       = 0;
    words_checked     = 0;
    out_block_setting = UNITY;
    model_reset();
    if (!$value$plusargs("tables=%s", table_dir)) $fatal(1, "+tables= missing");
    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "+out= missing");
    load_tables();
    bank_file = $fopen({out_dir, "/banks.txt"}, "w");
    mult_file = $fopen({out_dir, "/mult.txt"}, "w");
    if (bank_file == 0 || mult_file == 0) $fatal(1, "cannot open output files");
    void'($urandom(SEED));

    rst_n    = 1'b0;
    in_apply = 1'b0;
    in_disp  = DISP_W'(disp_list[1]);
    in_edge  = 10'(edge_list[1]);
    in_valid = 1'b0;
    in_first = 1'b0;
    for (int l = 0; l < FFT_LANES; l++) begin
      in_x[l] = '{re: 16'(ONE), im: 16'sd0};
      in_y[l] = '0;
    end
    last_applied = setting_of(disp_list[1], edge_list[1]);
    candidates.push_back(UNITY);
    candidates.push_back(last_applied);

    // Reset start from the held register value, pass-through until the swap
    ticks(4);
    @(negedge clk);
    rst_n = 1'b1;
    unity_words = 0;
    while (!out_bank_valid && unity_words < 4 * GEN_CLOCKS) begin
      tick();
      if (out_valid && !out_bank_valid) unity_words++;
    end
    if (unity_words == 0) fail("no pass-through word seen after reset");
    settle("reset start");

    // Every listed value, APPLY at rotating block positions
    for (int i = 0; i < disp_count; i++) begin
      apply_at(i % BLOCK_CLOCKS, i);
      settle($sformatf("list %0d", i));
    end

    // Values beyond the range are clamped
    while (phase != 0) tick();
    tick();
    apply_value(DISP_MAX + 777, EDGE_RESET);
    settle("clamp high");
    while (phase != BLOCK_CLOCKS - 1) tick();
    tick();
    apply_value(-(1 << (DISP_W - 1)), EDGE_RESET);
    settle("clamp low");

    // Back-to-back APPLYs one clock apart at every block position
    for (int p = 0; p < BLOCK_CLOCKS; p++) begin
      index_a = 5 + p % (disp_count - 5);
      index_b = 6 + p % (disp_count - 6);
      apply_at(p, index_a);
      apply_next(index_b);
      settle($sformatf("back to back at %0d", p));
      apply_at(p, index_b);
      apply_next(index_a);
      apply_next(index_b);
      settle($sformatf("three back to back at %0d", p));
    end

    // Second APPLY around the end of generation and the waiting bank
    gen_window_low  = GEN_CLOCKS - 3;
    gen_window_high = GEN_CLOCKS + BLOCK_CLOCKS + 3;
    for (int p = 0; p < BLOCK_CLOCKS; p++) begin
      for (int gap = gen_window_low; gap <= gen_window_high; gap++) begin
        index_a = (5 + gap) % disp_count;
        index_b = (6 + gap + p) % disp_count;
        if (disp_list[index_a] == disp_list[index_b]) index_b = 2;
        if (disp_list[index_a] == disp_list[index_b]) index_b = 1;
        apply_at(p, index_a);
        ticks(gap - 1);
        apply_next(index_b);
        settle($sformatf("gap %0d at %0d", gap, p));
      end
    end

    // APPLY mid-block while blocks stream, with a changing register value
    for (int trial = 0; trial < 4; trial++) begin
      for (int c = 0; c < 12 * GEN_CLOCKS / 10; c++) begin
        if ($urandom_range(99) < 6) begin
          apply_next($urandom_range(disp_count - 1));
        end else begin
          tick();
          if ($urandom_range(1) == 1) in_disp = DISP_W'($urandom);
          if ($urandom_range(1) == 1) in_edge = 10'($urandom);
        end
      end
      settle($sformatf("random %0d", trial));
    end

    // Reset during generation and while a bank waits
    for (int trial = 0; trial < 8; trial++) begin
      apply_at(trial % BLOCK_CLOCKS, 3 + trial);
      ticks($urandom_range(GEN_CLOCKS + BLOCK_CLOCKS));
      reset_for(1 + $urandom_range(3), 4 + trial);
      settle($sformatf("reset %0d", trial));
    end

    ticks(2 * LATENCY);
    $fclose(bank_file);
    $fclose(mult_file);

    $display("tb_cd N=%0d: %0d words checked, %0d APPLYs, %0d swaps", POINTS, words_checked,
             apply_count, swap_count);
    $display("tb_cd N=%0d: worst X error %0.3f LSB, worst Y error %0.3f LSB", POINTS, worst_x,
             worst_y);
    if (errors != 0) begin
      $display("tb_cd N=%0d: FAIL, %0d errors", POINTS, errors);
      $fatal(1, "tb_cd failed");
    end
    $display("tb_cd N=%0d: PASS", POINTS);
    $finish;
  end

endmodule
