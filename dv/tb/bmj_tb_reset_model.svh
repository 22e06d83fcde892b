// ============================================================================
// bmj_tb_reset_model.svh
// Reset synchronizers of the specification, edge by edge
// ============================================================================

// Every method works in samples: sample s is the value just before rising
// edge s, which is also what the design captures at that edge.
class bmj_tb_reset_model;
  // Samples after a global release whose channel state the specification
  // leaves open; the ADC driver keeps words invalid over them.
  localparam int UNKNOWN_SAMPLES = 8;

  int     num_channels;

  // Flop states, the values after the last processed edge
  bit     global_sync1;
  bit     global_sync2;
  bit     pin_sync1             [NUM_CHANNELS_MAX];
  bit     pin_sync2             [NUM_CHANNELS_MAX];
  bit     channel_ok            [NUM_CHANNELS_MAX];
  bit     soft_reset            [NUM_CHANNELS_MAX];

  // Outputs for the current sample
  bit     global_in_reset;
  bit     in_reset              [NUM_CHANNELS_MAX];
  bit     unknown               [NUM_CHANNELS_MAX];
  longint release_sample        [NUM_CHANNELS_MAX];  // first sample out of reset
  bit     phase_known           [NUM_CHANNELS_MAX];  // block origin known from a channel release
  longint unknown_until;
  longint global_release_sample;
  int     resets_seen           [NUM_CHANNELS_MAX];

  function new(int num_channels);
    this.num_channels = num_channels;
    global_sync1      = 0;
    global_sync2      = 0;
    unknown_until     = -1;
    foreach (pin_sync1[c]) begin
      pin_sync1[c]      = 0;
      pin_sync2[c]      = 0;
      channel_ok[c]     = 0;
      soft_reset[c]     = 0;
      in_reset[c]       = 1;
      unknown[c]        = 0;
      release_sample[c] = -1;
      phase_known[c]    = 0;
      resets_seen[c]    = 0;
    end
    global_in_reset = 1;
  endfunction

  // One rising edge. rst_n_sampled and pins are the values before the edge,
  // ctrl_write marks a CTRL write completing at this edge.
  function void step(longint sample, bit rst_n_sampled, bit [NUM_CHANNELS_MAX-1:0] pins,
                     bit [NUM_CHANNELS_MAX-1:0] ctrl_write, bit [NUM_CHANNELS_MAX-1:0] ctrl_value);
    bit was_in_reset[NUM_CHANNELS_MAX];

    // Outputs before the edge
    foreach (in_reset[c]) was_in_reset[c] = in_reset[c];
    global_in_reset = !rst_n_sampled || !global_sync2;
    for (int c = 0; c < NUM_CHANNELS_MAX; c++) begin
      unknown[c]  = !global_in_reset && (sample <= unknown_until);
      in_reset[c] = global_in_reset || !channel_ok[c] || unknown[c];
      if (!in_reset[c] && was_in_reset[c]) begin
        release_sample[c] = sample;
        phase_known[c]    = (sample != unknown_until + 1);
      end
      if (in_reset[c] && !was_in_reset[c]) resets_seen[c]++;
    end

    // Flops at the edge
    if (!rst_n_sampled) begin
      global_sync1 = 0;
      global_sync2 = 0;
      foreach (pin_sync1[c]) begin
        pin_sync1[c]  = 0;
        pin_sync2[c]  = 0;
        channel_ok[c] = 0;
        soft_reset[c] = 0;
      end
      return;
    end
    if (!global_sync2) begin
      global_sync2 = global_sync1;
      global_sync1 = 1;
      if (global_sync2) begin
        // The logic leaves reset with the next sample. How the channel
        // synchronizers start is not specified, so the channel state is
        // taken as settled after UNKNOWN_SAMPLES.
        global_release_sample = sample + 1;
        unknown_until         = sample + UNKNOWN_SAMPLES;
        foreach (pin_sync1[c]) begin
          pin_sync1[c]  = pins[c];
          pin_sync2[c]  = pins[c];
          channel_ok[c] = pins[c] && !soft_reset[c];
        end
      end
      return;
    end
    for (int c = 0; c < NUM_CHANNELS_MAX; c++) begin
      channel_ok[c] = pin_sync2[c] && !soft_reset[c];
      pin_sync2[c]  = pin_sync1[c];
      pin_sync1[c]  = pins[c];
      if (ctrl_write[c]) soft_reset[c] = ctrl_value[c];
    end
  endfunction

  // First out-of-reset sample is release_sample; block b starts at
  // release_sample + b * block_clocks
  function int block_phase(int channel, longint sample, int block_clocks);
    return int'((sample - release_sample[channel]) % block_clocks);
  endfunction
endclass
