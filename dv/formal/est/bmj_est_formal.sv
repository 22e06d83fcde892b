// ============================================================================
// bmj_est_formal.sv
// Scheduler grant bound harness, immediate assertions
// ============================================================================

module bmj_est_formal #(
    parameter int NUM_CHANNELS = 3,
    parameter int DRAIN_CLOCKS = 4,
    parameter int SWEEP_MAX    = 6
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_CHANNELS-1:0] raise,
    input logic [NUM_CHANNELS-1:0] channel_reset,
    input logic                    done_early
);

  localparam int INDEX_W = $clog2(NUM_CHANNELS);
  localparam int COUNT_W = 8;
  // A waiting channel sees at most NUM_CHANNELS-1 other sweeps, each held
  // for at most SWEEP_MAX clocks, or SWEEP_MAX-1 clocks and a drain, plus
  // one idle clock before the next grant.
  localparam int WAIT_BOUND = (NUM_CHANNELS - 1) * (SWEEP_MAX + DRAIN_CLOCKS + 2) + 1;

  // --------------------------------------------------------------------------
  // Reset in the first clock, free afterwards
  // --------------------------------------------------------------------------
  logic initial_q = 1'b1;

  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  always_comb begin
    if (initial_q) assume (!rst_n);
  end

  // --------------------------------------------------------------------------
  // Capture controllers as the scheduler sees them
  // --------------------------------------------------------------------------
  // A request rises only when the channel is out of reset and not granted,
  // and stays until the grant or the channel's reset.
  logic [NUM_CHANNELS-1:0] request_q;
  logic [NUM_CHANNELS-1:0] grant;
  logic [     INDEX_W-1:0] channel;
  logic                    start;
  logic                    abort;
  logic                    draining;
  logic                    sweep_done;
  logic [     COUNT_W-1:0] sweep_clocks_q;
  logic                    sweeping_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (channel_reset[c] || grant[c]) begin
          request_q[c] <= 1'b0;
        end else if (raise[c]) begin
          request_q[c] <= 1'b1;
        end
      end
    end
  end

  // Engine: a sweep ends at most SWEEP_MAX clocks after its grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweeping_q     <= 1'b0;
      sweep_clocks_q <= '0;
    end else if (start) begin
      sweeping_q     <= 1'b1;
      sweep_clocks_q <= COUNT_W'(1);
    end else if (abort || sweep_done) begin
      sweeping_q <= 1'b0;
    end else if (sweeping_q) begin
      sweep_clocks_q <= sweep_clocks_q + 1'b1;
    end
  end

  assign sweep_done = sweeping_q && (done_early || (sweep_clocks_q == COUNT_W'(SWEEP_MAX)));

  bmj_est_sched #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .DRAIN_CLOCKS(DRAIN_CLOCKS)
  ) u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_request   (request_q),
      .in_reset     (channel_reset),
      .in_sweep_done(sweep_done),
      .out_grant    (grant),
      .out_channel  (channel),
      .out_start    (start),
      .out_abort    (abort),
      .out_draining (draining)
  );

  // --------------------------------------------------------------------------
  // Observers
  // --------------------------------------------------------------------------
  logic [NUM_CHANNELS-1:0]              grant_q;
  logic [NUM_CHANNELS-1:0]              request_before_q;
  logic [NUM_CHANNELS-1:0]              reset_before_q;
  logic [NUM_CHANNELS-1:0][COUNT_W-1:0] others_q;
  logic [NUM_CHANNELS-1:0][COUNT_W-1:0] wait_q;
  logic [     COUNT_W-1:0]              abort_clocks_q;
  logic                                 aborted_q;
  logic                                 past_valid_q;
  logic [     INDEX_W-1:0]              next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q          <= '0;
      request_before_q <= '0;
      reset_before_q   <= '0;
      others_q         <= '0;
      wait_q           <= '0;
      abort_clocks_q   <= '0;
      aborted_q        <= 1'b0;
      past_valid_q     <= 1'b0;
      next_q           <= '0;
    end else begin
      grant_q          <= grant;
      request_before_q <= request_q;
      reset_before_q   <= channel_reset;
      past_valid_q     <= 1'b1;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (!request_q[c] || grant[c] || channel_reset[c]) begin
          others_q[c] <= '0;
          wait_q[c]   <= '0;
        end else begin
          wait_q[c] <= wait_q[c] + 1'b1;
          if (start) begin
            others_q[c] <= others_q[c] + 1'b1;
          end
        end
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (grant[c] && !grant_q[c]) begin
          next_q <= (c == NUM_CHANNELS - 1) ? '0 : INDEX_W'(c + 1);
        end
      end
      if (abort) begin
        aborted_q      <= 1'b1;
        abort_clocks_q <= '0;
      end else if (aborted_q && (grant != '0)) begin
        abort_clocks_q <= abort_clocks_q + 1'b1;
      end else begin
        aborted_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Round-robin reference
  // --------------------------------------------------------------------------
  // next_q is the channel after the last one granted, channel 0 after rst_n.
  // A new grant to channel g is in order when no channel met before g, going
  // round from next_q, was eligible in the decision clock.
  logic [NUM_CHANNELS-1:0] skipped;

  always_comb begin
    int distance_grant;
    int distance_other;
    distance_grant = 0;
    distance_other = 0;
    skipped = '0;
    for (int g = 0; g < NUM_CHANNELS; g++) begin
      if (grant[g] && !grant_q[g]) begin
        distance_grant = (g + NUM_CHANNELS - int'(next_q)) % NUM_CHANNELS;
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          distance_other = (c + NUM_CHANNELS - int'(next_q)) % NUM_CHANNELS;
          skipped[c] = (distance_other < distance_grant) && request_before_q[c] &&
              !reset_before_q[c];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    if (!initial_q && rst_n) begin
      assert ((grant & (grant - 1'b1)) == '0);
      assert (!abort || ((grant & channel_reset) != '0));
      assert (!draining || (grant != '0));
      assert (!start || ((grant != '0) && (grant_q == '0)));
      assert (!aborted_q || (abort_clocks_q <= COUNT_W'(DRAIN_CLOCKS)));
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        assert (others_q[c] <= COUNT_W'(NUM_CHANNELS - 1));
        assert (wait_q[c] <= COUNT_W'(WAIT_BOUND));
        assert (!(grant[c] && !grant_q[c] && past_valid_q) ||
                (request_before_q[c] && !reset_before_q[c]));
        assert (!(grant[c] && grant_q[c] == 1'b0 && grant_q != '0));
        assert (!(skipped[c] && past_valid_q));
      end
    end
  end

  // A grant after an abort, a channel that waited the whole bound, and a
  // grant after NUM_CHANNELS-1 other sweeps
  always_comb begin
    if (!initial_q && rst_n) begin
      cover (aborted_q && (abort_clocks_q == COUNT_W'(DRAIN_CLOCKS)));
      cover (wait_q[0] == COUNT_W'(WAIT_BOUND));
      cover (grant[0] && !grant_q[0] && (others_q[0] == COUNT_W'(NUM_CHANNELS - 1)));
    end
  end

endmodule
