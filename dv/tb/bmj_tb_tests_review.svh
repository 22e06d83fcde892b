// ============================================================================
// bmj_tb_tests_review.svh
// Top-level tests of the design review cases
// ============================================================================

// ----------------------------------------------------------------------------
// APPLY storms against the coefficient model, commands around a channel reset
// ----------------------------------------------------------------------------
class bmj_tb_test_apply_blocks extends bmj_tb_test;
  localparam int CHANNEL = 0;
  localparam int RESET_CHANNEL = 1;
  localparam int ROUNDS = 30;
  localparam int GRID_SPACING = 200;  // ps/nm
  localparam int SETTLED_BLOCKS = 8;
  localparam int MULT_LATENCY = 5;  // dispersion compensation unit, build figures
  localparam int EDGE_RESET = 308;
  localparam real WAVELENGTH = 1550.0e-9;
  localparam real LIGHT_SPEED = 299792458.0;
  localparam real SAMPLE_RATE = 128.0e9 / 3.0;

  // Per bin: twice the specified |c - H| of 9.0e-4, and the product's rounding
  localparam real TOLERANCE_RELATIVE = 2.0e-3;
  localparam real TOLERANCE_LSB = 2.0;

  string dump_path;
  int    grid      [ $];
  int    values    [ $];
  int    entries   [];
  real   coef_re   [ $];
  real   coef_im   [ $];

  function new(bmj_tb_env env);
    super.new(env);
  endfunction

  task body();
    // The block lag below is the multiplier latency at one clock per block
    if (cfg.block_clocks != 1) begin
      tb_error("apply_blocks needs one clock per block (small build)");
      return;
    end
    dump_path = {cfg.out_dir, "/mult_dump.txt"};
    env.adc[CHANNEL].start_random(0.0, 90);
    env.clocks(20);
    reset_commands();
    apply_storm();
  endtask

  // --------------------------------------------------------------------------
  // Commands in reset and in the first clock after it
  // --------------------------------------------------------------------------
  task reset_commands();
    bit     [31:0] commands[4];
    bit     [31:0] rdata;
    bit     [31:0] status;
    bit            error;
    longint        start;
    if (cfg.num_channels <= RESET_CHANNEL) return;
    commands = '{CMD_APPLY, CMD_COMMIT, CMD_SNAPSHOT, CMD_SWEEP_START};
    env.port_vif.cb.ch_rst_n[RESET_CHANNEL] <= 1'b0;
    env.clocks(8);
    foreach (commands[i]) command(RESET_CHANNEL, commands[i], EXP_ERR);
    env.apb.read(ch_addr(RESET_CHANNEL, CH_EST_STATUS), status, EXP_ERR);

    // Release with SWEEP_START in the last clock that refuses: no sweep starts
    env.port_vif.cb.ch_rst_n[RESET_CHANNEL] <= 1'b1;
    start = edge_now();
    env.apb.access_at(start + 3, 1, ch_addr(RESET_CHANNEL, CH_CMD), CMD_SWEEP_START, EXP_ERR, rdata,
                      error);
    env.wait_out_of_reset(RESET_CHANNEL);
    env.clocks(4);
    env.apb.read(ch_addr(RESET_CHANNEL, CH_EST_STATUS), status);
    if (status[1:0] != 2'b00)
      tb_error($sformatf(
               "channel %0d: EST_STATUS 0x%0h after a refused SWEEP_START", RESET_CHANNEL, status));

    // Reset again, then SWEEP_START in the first clock that accepts
    env.port_vif.cb.ch_rst_n[RESET_CHANNEL] <= 1'b0;
    env.clocks(10);
    env.port_vif.cb.ch_rst_n[RESET_CHANNEL] <= 1'b1;
    start = edge_now();
    env.apb.access_at(start + 4, 1, ch_addr(RESET_CHANNEL, CH_CMD), CMD_SWEEP_START, EXP_OK, rdata,
                      error);
    env.clocks(4);
    env.apb.read(ch_addr(RESET_CHANNEL, CH_EST_STATUS), status);
    if (status[1:0] != 2'b01)
      tb_error($sformatf(
               "channel %0d: EST_STATUS 0x%0h after SWEEP_START in the first clock out of reset",
               RESET_CHANNEL,
               status
               ));

    // A reset drops the sweep again
    env.port_vif.cb.ch_rst_n[RESET_CHANNEL] <= 1'b0;
    env.clocks(10);
    env.port_vif.cb.ch_rst_n[RESET_CHANNEL] <= 1'b1;
    env.wait_out_of_reset(RESET_CHANNEL);
    env.apb.read(ch_addr(RESET_CHANNEL, CH_EST_STATUS), status);
    if (status[0])
      tb_error($sformatf("channel %0d: sweep busy after a channel reset", RESET_CHANNEL));
  endtask

  // --------------------------------------------------------------------------
  // APPLY storm with the multiplier's blocks dumped
  // --------------------------------------------------------------------------
  // Distinct values from a shuffled grid
  function void shuffle_grid();
    grid.delete();
    for (int value = -cfg.disp_max; value <= cfg.disp_max; value += GRID_SPACING) begin
      grid.push_back(value);
    end
    for (int i = grid.size() - 1; i > 0; i--) begin
      int j;
      int held;
      j       = rng.range(0, i);
      held    = grid[i];
      grid[i] = grid[j];
      grid[j] = held;
    end
  endfunction

  function int new_value();
    int value;
    value = grid.pop_front();
    values.push_back(value);
    return value;
  endfunction

  task apply_value(int value);
    env.apb.write(ch_addr(CHANNEL, CH_DISP), 32'(value));
    command(CHANNEL, CMD_APPLY);
  endtask

  task apply_storm();
    int first;
    values.delete();
    shuffle_grid();
    first = new_value();
    apply_value(first);
    wait_bank(CHANNEL, first);

    bmj_tb_probe_hub::dump_fd = $fopen(dump_path, "w");
    if (bmj_tb_probe_hub::dump_fd == 0) begin
      tb_error($sformatf("cannot open %s", dump_path));
      return;
    end
    bmj_tb_probe_hub::dump_limit = 1000000;
    bmj_tb_probe_hub::dump_on    = 1;
    env.clocks(SETTLED_BLOCKS + MULT_LATENCY);

    // Pairs one transfer apart, pairs a generation apart, and single values
    for (int round = 0; round < ROUNDS; round++) begin
      int count;
      count = rng.range(1, 3);
      for (int k = 0; k < count; k++) begin
        apply_value(new_value());
        case (rng.range(
            0, 3
        ))
          0: ;
          1: env.clocks(rng.range(1, 8));
          2: env.clocks(rng.range(18, 32));
          default: env.clocks(rng.range(0, 60));
        endcase
      end
      env.clocks(rng.range(0, 40));
    end
    wait_bank(CHANNEL, values[$]);
    env.clocks(SETTLED_BLOCKS + MULT_LATENCY);
    bmj_tb_probe_hub::dump_on = 0;
    $fclose(bmj_tb_probe_hub::dump_fd);
  endtask

  // --------------------------------------------------------------------------
  // Model: band-limited quadratic phase of the dispersion unit document
  // --------------------------------------------------------------------------
  function void build_coefficients();
    int  points;
    int  band_entry;
    real step;
    points = cfg.fft_points;
    band_entry = EDGE_RESET * points / 1024;
    step = WAVELENGTH ** 2 * 1.0e-3 * (SAMPLE_RATE / points) ** 2 / (2.0 * LIGHT_SPEED);
    coef_re.delete();
    coef_im.delete();
    entries = new[points];
    foreach (entries[p]) entries[p] = entry_of(p);
    foreach (values[v]) begin
      for (int m = 0; m <= points / 2; m++) begin
        int  r;
        real turns;
        r = (m > band_entry) ? m - band_entry : 0;
        turns = step * real'(values[v]) * real'(m * m - 2 * r * r);
        turns = turns - $floor(turns);
        coef_re.push_back($cos(2.0 * 3.14159265358979 * turns));
        coef_im.push_back(-$sin(2.0 * 3.14159265358979 * turns));
      end
    end
  endfunction

  function int entry_of(int position);
    int bits;
    int bin;
    bits = $clog2(cfg.fft_points);
    bin  = 0;
    for (int b = 0; b < bits; b++) bin |= ((position >> b) & 1) << (bits - 1 - b);
    return (bin < cfg.fft_points - bin) ? bin : cfg.fft_points - bin;
  endfunction

  // Worst excess of |out - in * H| over the tolerance, both polarizations
  function real worst_excess(cpx_t in_x[], cpx_t in_y[], cpx_t out_x[], cpx_t out_y[],
                             int value_index);
    real worst;
    int  base;
    worst = -1.0e9;
    base  = value_index * (cfg.fft_points / 2 + 1);
    for (int p = 0; p < cfg.fft_points; p++) begin
      int  m;
      real hr;
      real hi;
      m  = entries[p];
      hr = coef_re[base+m];
      hi = coef_im[base+m];
      for (int pol = 0; pol < 2; pol++) begin
        cpx_t a;
        cpx_t b;
        real  er;
        real  ei;
        real  excess;
        a = pol == 0 ? in_x[p] : in_y[p];
        b = pol == 0 ? out_x[p] : out_y[p];
        // Saturated products have no exact value to compare
        if (b.re == 16'sh7FFF || b.re == 16'sh8000 || b.im == 16'sh7FFF || b.im == 16'sh8000)
          continue;
        er = real'(b.re) - (real'(a.re) * hr - real'(a.im) * hi);
        ei = real'(b.im) - (real'(a.re) * hi + real'(a.im) * hr);
        excess = $sqrt(er * er + ei * ei) -
            TOLERANCE_RELATIVE * $sqrt(real'(a.re) ** 2 + real'(a.im) ** 2) - TOLERANCE_LSB;
        if (excess > worst) worst = excess;
      end
    end
    return worst;
  endfunction

  // --------------------------------------------------------------------------
  // Dump reading: F lines hold the multiplier input as their second block,
  // I lines hold its output as their first
  // --------------------------------------------------------------------------
  function void parse_block(string text, ref cpx_t values_out[]);
    values_out = new[cfg.fft_points];
    for (int p = 0; p < cfg.fft_points; p++) begin
      int    offset;
      string word;
      offset        = 8 * (cfg.fft_points - 1 - p);
      word          = text.substr(offset, offset + 7);
      values_out[p] = word.atohex();
    end
  endfunction

  task finish();
    int    fd;
    string line;
    string kind;
    int    shift;
    string first_text;
    string second_text;
    cpx_t  mult_in_x   [ $][];
    cpx_t  mult_in_y   [ $][];
    cpx_t  mult_out_x  [ $][];
    cpx_t  mult_out_y  [ $][];
    cpx_t  block_x     [];
    cpx_t  block_y     [];
    bit    have_x_in;
    bit    have_x_out;
    int    lag;
    int    last_index;
    int    swaps_seen;
    int    mixed;
    int    backwards;
    int    checked;
    real   closest;
    real   loosest;
    build_coefficients();
    fd = $fopen(dump_path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot read %s", dump_path));
      return;
    end
    have_x_in  = 0;
    have_x_out = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%s %d %s %s", kind, shift, first_text, second_text) != 4) continue;
      if (kind == "F") begin
        parse_block(second_text, block_y);
        if (!have_x_in) block_x = block_y;
        else begin
          mult_in_x.push_back(block_x);
          mult_in_y.push_back(block_y);
        end
        have_x_in = !have_x_in;
      end else if (kind == "I") begin
        parse_block(first_text, block_y);
        if (!have_x_out) block_x = block_y;
        else begin
          mult_out_x.push_back(block_x);
          mult_out_y.push_back(block_y);
        end
        have_x_out = !have_x_out;
      end
    end
    $fclose(fd);
    tb_info($sformatf(
            "multiplier blocks dumped: %0d in, %0d out, %0d dispersion values",
            mult_in_x.size(),
            mult_out_x.size(),
            values.size()
            ));
    if (mult_in_x.size() < 4 * SETTLED_BLOCKS || mult_out_x.size() < 4 * SETTLED_BLOCKS) begin
      tb_error("too few multiplier blocks dumped");
      return;
    end

    // Output block i holds input block i - lag, the multiplier latency
    lag        = MULT_LATENCY;

    // Every block matches exactly one applied value, never an older one
    // than the block before it
    last_index = 0;
    swaps_seen = 0;
    mixed      = 0;
    backwards  = 0;
    checked    = 0;
    closest    = 1.0e9;
    loosest    = -1.0e9;
    for (int i = lag; i < mult_out_x.size() && i - lag < mult_in_x.size(); i++) begin
      int fit_count;
      int fit_index;
      fit_count = 0;
      fit_index = -1;
      for (int v = 0; v < values.size(); v++) begin
        real excess;
        excess = worst_excess(mult_in_x[i-lag], mult_in_y[i-lag], mult_out_x[i], mult_out_y[i], v);
        if (excess <= 0.0) begin
          fit_count++;
          fit_index = v;
          if (excess > loosest) loosest = excess;
        end else if (excess < closest) closest = excess;
      end
      checked++;
      if (fit_count != 1) begin
        mixed++;
        if (mixed <= 5)
          tb_error($sformatf(
                   "multiplier block %0d matches %0d of the applied values, exactly one expected",
                   i,
                   fit_count
                   ));
        continue;
      end
      if (fit_index < last_index) begin
        backwards++;
        if (backwards <= 5)
          tb_error($sformatf(
                   "multiplier block %0d uses %0d ps/nm after %0d ps/nm, applied earlier",
                   i,
                   values[fit_index],
                   values[last_index]
                   ));
      end
      if (fit_index != last_index) swaps_seen++;
      last_index = fit_index;
    end
    tb_info($sformatf(
            "multiplier blocks checked %0d, setting changes %0d, blocks matching no single value %0d, older value %0d",
            checked,
            swaps_seen,
            mixed,
            backwards
            ));
    tb_info($sformatf(
            "closest value that did not fit a block missed its tolerance by %0.1f LSB, every fit kept %0.1f LSB inside it",
            closest,
            -loosest
            ));
    if (values[last_index] != values[$])
      tb_error($sformatf(
               "last block uses %0d ps/nm, the last APPLY %0d", values[last_index], values[$]));
    if (swaps_seen < ROUNDS / 2)
      tb_error($sformatf("only %0d setting changes reached the multiplier", swaps_seen));

    // The dump takes about 30 MB and is kept only for a failing run
    if (error_count == 0) void'($system($sformatf("rm -f %s", dump_path)));
  endtask
endclass

// Tests of this file, asked for by name when the other lists have none
function automatic bmj_tb_test create_review_test(string name, bmj_tb_env env);
  bmj_tb_test_apply_blocks apply_blocks;
  case (name)
    "apply_blocks": begin
      apply_blocks = new(env);
      return apply_blocks;
    end
    default: return null;
  endcase
endfunction
