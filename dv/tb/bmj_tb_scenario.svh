// ============================================================================
// bmj_tb_scenario.svh
// Scenario folder reader of the model's vector format
// ============================================================================

class bmj_tb_scenario;
  string folder;
  int values[string];
  int model_values[string];  // model.txt
  string reg_keys[$];  // register keys in file order
  logic [4095:0] adc_words[int];
  logic [63:0] wave[int];
  logic [7:0] marks[int];
  int score_first[$];
  int score_last[$];

  // Keys of the format, in their order
  static
  string
  known_keys[$] = '{
      "fft_points",
      "clocks",
      "adc_source",
      "phi_init_q30",
      "wave_os",
      "wave_pad",
      "wave_points",
      "skew_0",
      "skew_1",
      "skew_2",
      "skew_3",
      "mod_change_clock",
      "mod_after",
      "score_windows",
      "expect_slips_run",
      "pattern",
      "dbp_plain_channel",
      "dbp_on_clock",
      "dbp_scale_clock"
  };
  static
  string
  reg_names[$] = '{
      "reg_DISP",
      "reg_MODE",
      "reg_DESKEW",
      "reg_ADC_LOOP",
      "reg_GAIN_TARGET",
      "reg_FFT_SCALE",
      "reg_TED_CTRL",
      "reg_FARROW_CTRL",
      "reg_MIMO_CTRL",
      "reg_MIMO_UPDATES",
      "reg_FOE_CTRL",
      "reg_BPS_CTRL",
      "reg_FEC_SCALE"
  };
  static
  string
  dbp_reg_names[$] = '{
      "reg_DBP_CTRL",
      "reg_DBP_XI",
      "reg_DBP_TAP01",
      "reg_DBP_TAP23",
      "reg_DBP_TAP45",
      "reg_DBP_TAP67",
      "reg_DBP_TAP8"
  };

  static function bit [7:0] reg_offset(string key);
    foreach (reg_names[i]) if (reg_names[i] == key) return CH_CFG_OFFSETS[i];
    foreach (dbp_reg_names[i]) if (dbp_reg_names[i] == key) return CH_DBP_OFFSETS[i];
    if (key == "reg_CMA_RADIUS") return CH_CMA_RADIUS;
    return 8'hFF;
  endfunction

  // PILOT_CTRL of the pilot settings from word 0 (change -1) or of change i
  function bit [31:0] pilot_ctrl(int change);
    string prefix;
    int    spacing;
    prefix = change < 0 ? "pilot_" : $sformatf("pilot_change_%0d_", change);
    case (get(
        {prefix, "period"}
    ))
      16: spacing = 0;
      32: spacing = 1;
      64: spacing = 2;
      default: begin
        tb_error($sformatf("scenario %s: pilot period %0d", folder, get({prefix, "period"})));
        spacing = 1;
      end
    endcase
    return 32'(get(
        {prefix, "enable"}
    ) & 1) | (32'(spacing) << 4) | (32'(get(
        {prefix, "dwell"}
    ) - 1) << 8) | (32'(get(
        {prefix, "half_window"}
    ) & 7) << 12) | (32'(get(
        {prefix, "threshold"}
    )) << 16);
  endfunction

  function int pilot_changes();
    return get_or("pilot_changes", 0);
  endfunction

  function bit is_known(string key);
    foreach (known_keys[i]) if (known_keys[i] == key) return 1;
    if (key.len() > 12 && key.substr(0, 11) == "score_first_") return 1;
    if (key.len() > 11 && key.substr(0, 10) == "score_last_") return 1;
    if (key.len() > 13 && key.substr(0, 12) == "expect_slips_") return 1;
    if (key.len() > 5 && key.substr(0, 4) == "lock_") return 1;
    if (key.len() > 6 && key.substr(0, 5) == "drift_") return 1;
    if (key.len() > 6 && key.substr(0, 5) == "pilot_") return 1;
    if (key == "reg_CMA_RADIUS") return 1;
    foreach (reg_names[i]) if (reg_names[i] == key) return 1;
    foreach (dbp_reg_names[i]) if (dbp_reg_names[i] == key) return 1;
    return 0;
  endfunction

  // A result of the model, from model.txt
  function int get_model(string key);
    if (!model_values.exists(key)) begin
      tb_error($sformatf("scenario %s: model result %s missing", folder, key));
      return -1;
    end
    return model_values[key];
  endfunction

  function bit read_model(string folder);
    int    fd;
    string key;
    int    value;
    int    count;
    fd = $fopen({folder, "/model.txt"}, "r");
    if (fd == 0) begin
      tb_error($sformatf("scenario %s: no model.txt", folder));
      return 0;
    end
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%s %d\n", key, value);
      if (count <= 0) break;
      if (count != 2) begin
        tb_error($sformatf("scenario %s: unparsed model.txt line after %s", folder, key));
        $fclose(fd);
        return 0;
      end
      model_values[key] = value;
    end
    $fclose(fd);
    return 1;
  endfunction

  function bit has(string key);
    return values.exists(key);
  endfunction

  // A key that older scenarios leave out, with its meaning when absent
  function int get_or(string key, int absent);
    return values.exists(key) ? values[key] : absent;
  endfunction

  function int get(string key);
    if (!values.exists(key)) begin
      tb_error($sformatf("scenario %s: key %s missing", folder, key));
      return 0;
    end
    return values[key];
  endfunction

  // Returns 0 when the folder cannot be read completely
  function bit load(string folder, int fft_points);
    int    fd;
    string key;
    int    value;
    int    count;
    this.folder = folder;
    fd = $fopen({folder, "/config.txt"}, "r");
    if (fd == 0) begin
      tb_error($sformatf("scenario %s: no config.txt", folder));
      return 0;
    end
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%s %d\n", key, value);
      if (count <= 0) break;
      if (count != 2) begin
        tb_error($sformatf("scenario %s: unparsed line after key %s", folder, key));
        $fclose(fd);
        return 0;
      end
      if (!is_known(key)) begin
        tb_error($sformatf("scenario %s: unknown key %s", folder, key));
        $fclose(fd);
        return 0;
      end
      values[key] = value;
      if (key.len() > 4 && key.substr(0, 3) == "reg_") reg_keys.push_back(key);
    end
    $fclose(fd);
    if (get("fft_points") != fft_points) begin
      tb_error($sformatf(
               "scenario %s is for %0d points, build has %0d", folder, get("fft_points"), fft_points
               ));
      return 0;
    end
    if (has("pilot_enable") && !read_model(folder)) return 0;
    for (int k = 0; k < get("score_windows"); k++) begin
      score_first.push_back(get($sformatf("score_first_%0d", k)));
      score_last.push_back(get($sformatf("score_last_%0d", k)));
    end

    // Vectors
    $readmemh({folder, "/adc.hex"}, adc_words);
    if (adc_words.num() != get("clocks")) begin
      tb_error($sformatf("scenario %s: adc.hex missing or short", folder));
      return 0;
    end
    if (get("adc_source") == 1) begin
      $readmemh({folder, "/wave.hex"}, wave);
      if (wave.num() != get("wave_points")) begin
        tb_error($sformatf("scenario %s: wave.hex missing or short", folder));
        return 0;
      end
    end
    if (get("pattern") == 1) begin
      $readmemh({folder, "/pattern.hex"}, marks);
      if (marks.num() != get("clocks")) begin
        tb_error($sformatf("scenario %s: pattern.hex missing or short", folder));
        return 0;
      end
    end
    tb_info($sformatf(
            "scenario %s: %0d words, source %0d, pattern %0d",
            folder,
            get(
                "clocks"
            ),
            get(
                "adc_source"
            ),
            get(
                "pattern"
            )
            ));
    return 1;
  endfunction
endclass
