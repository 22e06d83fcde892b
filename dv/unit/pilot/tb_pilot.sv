// ============================================================================
// tb_pilot.sv
// Vector testbench of the pilot unit
// ============================================================================

module tb_pilot;

  import bmj_pkg::*;

  localparam int INFO_W = $bits(pilot_info_t);
  localparam int MAX_REPORTS = 8;
  localparam int STATES = 4;

  // --------------------------------------------------------------------------
  // Clock and design
  // --------------------------------------------------------------------------
  logic                             clk;
  logic                             rst_n;
  cpx_t        [SYMS-1:0]           in_x;
  cpx_t        [SYMS-1:0]           in_y;
  side_t                            in_side;
  theta_t      [SYMS-1:0]           in_phase;
  pilot_cfg_t                       in_cfg;
  cpx_t        [SYMS-1:0]           out_x;
  cpx_t        [SYMS-1:0]           out_y;
  side_t                            out_side;
  theta_t      [     1:0][SYMS-1:0] out_phase;
  pilot_info_t [     1:0]           out_info;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  bmj_pilot u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_x     (in_x),
      .in_y     (in_y),
      .in_side  (in_side),
      .in_phase (in_phase),
      .in_cfg   (in_cfg),
      .out_x    (out_x),
      .out_y    (out_y),
      .out_side (out_side),
      .out_phase(out_phase),
      .out_info (out_info)
  );

  // --------------------------------------------------------------------------
  // Vector files
  // --------------------------------------------------------------------------
  // One stimulus line per clock: rst_n, settings, sideband, X, Y, phase. One
  // expected line per clock, sampled before that clock's inputs are applied:
  // F compares every output bit, R checks a low valid mark and a zero
  // description, N checks nothing. Output line m holds the state after clock
  // edge m - 1, so input line k returns on output line k + LAT_PILOT.
  int                               stim_fd;
  int                               exp_fd;
  string                            stim_name;
  string                            exp_name;
  int                               lines;
  int                               line_count;

  logic                             stim_rst_n;
  pilot_cfg_t                       stim_cfg;
  side_t                            stim_side;
  cpx_t        [SYMS-1:0]           stim_x;
  cpx_t        [SYMS-1:0]           stim_y;
  theta_t      [SYMS-1:0]           stim_phase;

  byte                              exp_mode;
  int                               exp_segment;
  int                               exp_word;
  side_t                            exp_side;
  cpx_t        [SYMS-1:0]           exp_x;
  cpx_t        [SYMS-1:0]           exp_y;
  theta_t      [     1:0][SYMS-1:0] exp_phase;
  pilot_info_t [     1:0]           exp_info;

  int                               errors;
  int                               words_checked;
  int                               reset_checked;

  task automatic open_files();
    string tag;
    int    side_w;
    int    cfg_w;
    int    info_w;
    int    latency;
    if (!$value$plusargs("stim=%s", stim_name) || !$value$plusargs("exp=%s", exp_name)) begin
      $fatal(1, "testbench needs +stim=FILE and +exp=FILE");
    end
    stim_fd = $fopen(stim_name, "r");
    exp_fd  = $fopen(exp_name, "r");
    if (stim_fd == 0 || exp_fd == 0) begin
      $fatal(1, "cannot open %s or %s", stim_name, exp_name);
    end

    // Widths of the generator against the package
    if ($fscanf(
            stim_fd, "%s %d %d %d %d %d\n", tag, side_w, cfg_w, info_w, latency, lines
        ) != 6 || tag != "pilot_tb") begin
      $fatal(1, "bad header in %s", stim_name);
    end
    if (side_w != $bits(
            side_t
        ) || cfg_w != $bits(
            pilot_cfg_t
        ) || info_w != INFO_W || latency != LAT_PILOT) begin
      $fatal(1, "vector widths %0d %0d %0d and latency %0d differ from the package", side_w, cfg_w,
             info_w, latency);
    end
  endtask

  function automatic bit read_stim();
    int fields;
    fields = $fscanf(stim_fd, "%h %h %h %h %h %h\n", stim_rst_n, stim_cfg, stim_side, stim_x,
                     stim_y, stim_phase);
    if (fields == 6) return 1'b1;
    if (fields > 0) $fatal(1, "bad stimulus line %0d", line_count + 1);
    return 1'b0;
  endfunction

  task automatic read_expected();
    int fields;
    fields = $fscanf(
        exp_fd,
        "%c %d %d %h %h %h %h %h\n",
        exp_mode,
        exp_segment,
        exp_word,
        exp_side,
        exp_x,
        exp_y,
        exp_phase,
        exp_info
    );
    if (fields != 8) $fatal(1, "bad expected line %0d", line_count);
  endtask

  // --------------------------------------------------------------------------
  // Comparison
  // --------------------------------------------------------------------------
  function automatic void report(string what);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("tb_pilot: MISMATCH clock %0d segment %0d word %0d %s", line_count, exp_segment,
               exp_word, what);
    end
  endfunction

  function automatic void compare_symbols(string name, cpx_t [SYMS-1:0] seen,
                                          cpx_t [SYMS-1:0] expected);
    for (int i = 0; i < SYMS; i++) begin
      if (seen[i] !== expected[i]) begin
        // Cast each component to int, because the simulator prints a signed member of a
        // packed struct array element as the unsigned value of the whole element
        report($sformatf(
               "%s[%0d] expected (%0d, %0d) seen (%0d, %0d)",
               name,
               i,
               int'(expected[i].re),
               int'(expected[i].im),
               int'(seen[i].re),
               int'(seen[i].im)
               ));
        return;
      end
    end
  endfunction

  function automatic void compare_line();
    case (exp_mode)
      "F": begin
        words_checked++;
        if (out_side !== exp_side) begin
          report($sformatf("out_side expected %h seen %h", exp_side, out_side));
        end
        compare_symbols("out_x", out_x, exp_x);
        compare_symbols("out_y", out_y, exp_y);
        for (int p = 0; p < 2; p++) begin
          for (int i = 0; i < SYMS; i++) begin
            if (out_phase[p][i] !== exp_phase[p][i]) begin
              report($sformatf(
                     "out_phase[%0d][%0d] expected %0d seen %0d",
                     p,
                     i,
                     exp_phase[p][i],
                     out_phase[p][i]
                     ));
              break;
            end
          end
          if (out_info[p] !== exp_info[p]) begin
            report($sformatf("out_info[%0d] expected %h seen %h", p, exp_info[p], out_info[p]));
          end
        end
      end
      "R": begin
        reset_checked++;
        if (out_side.valid !== 1'b0 || out_info !== '0) begin
          report($sformatf("in or after reset: valid %b info %h", out_side.valid, out_info));
        end
      end
      "N": ;
      default: $fatal(1, "bad mode on expected line %0d", line_count);
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Cover points of the unit, on the compared words
  // --------------------------------------------------------------------------
  // The settings of each word are delayed beside it, for the spacing and
  // half-window of the words that leave locked
  pilot_cfg_t [LAT_PILOT-1:0]           cfg_line;
  theta_t     [LAT_PILOT-1:0][SYMS-1:0] phase_line;
  logic       [          1:0]           cover_seen_q;
  logic       [          1:0]           cover_state_q        [     2];
  int                                   cover_state          [STATES];
  int                                   cover_transition     [STATES] [STATES];
  int                                   cover_locked_m_zero  [     3];
  int                                   cover_locked_m_clamp [     3];
  int                                   cover_exchanged      [     2];
  int                                   cover_loss;
  int                                   cover_held;
  int                                   cover_errors;
  int                                   cover_first_lock;
  int                                   cover_invalid_locked;

  function automatic void sample_cover(pilot_cfg_t cfg, theta_t [SYMS-1:0] phase);
    int spacing;
    int clamp;
    int half_window;
    spacing     = (cfg.spacing == 2'd3) ? 2 : int'(cfg.spacing);
    clamp       = (128 >> (4 + spacing)) - 1;
    half_window = (int'(cfg.half_window) > clamp) ? clamp : int'(cfg.half_window);
    for (int p = 0; p < 2; p++) begin
      cover_state[out_info[p].state]++;
      if (cover_seen_q[p]) cover_transition[cover_state_q[p]][out_info[p].state]++;
      if (out_info[p].state == PILOT_LOCKED) begin
        if (half_window == 0) cover_locked_m_zero[spacing]++;
        if (half_window == clamp) cover_locked_m_clamp[spacing]++;
        if (out_info[p].errors != 0) cover_errors++;
        if (out_info[p].change) cover_first_lock++;
        if (!out_side.valid) cover_invalid_locked++;
      end
      if (out_info[p].state inside {PILOT_VERIFY, PILOT_LOCKED}
          && out_info[p].sequence_id != p[0]) begin
        cover_exchanged[p]++;
      end
      if (out_info[p].loss) cover_loss++;
      if (out_info[p].state inside {PILOT_SEARCH, PILOT_VERIFY} && out_phase[p] != phase) begin
        cover_held++;
      end
      cover_state_q[p] = out_info[p].state;
      cover_seen_q[p]  = 1'b1;
    end
  endfunction

  function automatic void print_cover();
    string names[STATES] = '{"off", "search", "verify", "locked"};
    int legal[STATES][STATES] = '{'{1, 1, 0, 0}, '{1, 1, 1, 0}, '{1, 1, 1, 1}, '{1, 1, 0, 1}};
    for (int s = 0; s < STATES; s++)
    $display("tb_pilot: cover state_%s %0d", names[s], cover_state[s]);
    for (int a = 0; a < STATES; a++) begin
      for (int b = 0; b < STATES; b++) begin
        if (legal[a][b] != 0) begin
          $display("tb_pilot: cover transition_%s_to_%s %0d", names[a], names[b],
                   cover_transition[a][b]);
        end else if (cover_transition[a][b] != 0) begin
          errors++;
          $display("tb_pilot: MISMATCH state went from %s to %s %0d times", names[a], names[b],
                   cover_transition[a][b]);
        end
      end
    end
    for (int s = 0; s < 3; s++) begin
      $display("tb_pilot: cover locked_p%0d_m_zero %0d", 16 << s, cover_locked_m_zero[s]);
      $display("tb_pilot: cover locked_p%0d_m_clamp %0d", 16 << s, cover_locked_m_clamp[s]);
    end
    $display("tb_pilot: cover exchanged_x %0d", cover_exchanged[0]);
    $display("tb_pilot: cover exchanged_y %0d", cover_exchanged[1]);
    $display("tb_pilot: cover lock_loss %0d", cover_loss);
    $display("tb_pilot: cover held_source %0d", cover_held);
    $display("tb_pilot: cover locked_errors %0d", cover_errors);
    $display("tb_pilot: cover lock_first_word %0d", cover_first_lock);
    $display("tb_pilot: cover invalid_locked_word %0d", cover_invalid_locked);
  endfunction

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  initial begin
    rst_n         = 1'b0;
    in_x          = '0;
    in_y          = '0;
    in_side       = SIDE_IDLE;
    in_phase      = '0;
    in_cfg        = '0;
    cfg_line      = '0;
    cover_seen_q  = '0;
    errors        = 0;
    words_checked = 0;
    reset_checked = 0;
    line_count    = 0;
    open_files();

    while (read_stim()) begin
      @(negedge clk);
      read_expected();
      compare_line();
      if (exp_mode == "F") begin
        sample_cover(cfg_line[LAT_PILOT-1], phase_line[LAT_PILOT-1]);
      end else begin
        cover_seen_q = '0;
      end

      rst_n    = stim_rst_n;
      in_cfg   = stim_cfg;
      in_side  = stim_side;
      in_x     = stim_x;
      in_y     = stim_y;
      in_phase = stim_phase;
      for (int s = LAT_PILOT - 1; s > 0; s--) begin
        cfg_line[s]   = cfg_line[s-1];
        phase_line[s] = phase_line[s-1];
      end
      cfg_line[0]   = stim_cfg;
      phase_line[0] = stim_phase;
      line_count++;
    end

    if (line_count != lines) begin
      errors++;
      $display("tb_pilot: MISMATCH %0d stimulus lines read of %0d", line_count, lines);
    end
    print_cover();
    $display("tb_pilot: %0d clocks, %0d words compared, %0d clocks in or after reset", line_count,
             words_checked, reset_checked);
    if (errors == 0 && words_checked > 0) begin
      $display("tb_pilot: PASS");
    end else begin
      $display("tb_pilot: FAIL %0d mismatches", errors);
    end
    $fclose(stim_fd);
    $fclose(exp_fd);
    $finish;
  end

endmodule
