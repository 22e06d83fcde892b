// ============================================================================
// bmj_est_chk.sv
// Estimator grant, handshake and result assertions
// ============================================================================

module bmj_est_chk #(
    parameter int NUM_CHANNELS = 4,
    parameter int DRAIN_CLOCKS = 128,
    parameter int ENGINE_LANES = bmj_est_pkg::EST_LANES
) (
    input logic                                                              clk,
    input logic                                                              rst_n,
    input logic [            NUM_CHANNELS-1:0]                               ch_in_reset,
    input logic [            NUM_CHANNELS-1:0]                               start,
    input logic [            NUM_CHANNELS-1:0]                               busy,
    input logic [            NUM_CHANNELS-1:0]                               done,
    input logic [            NUM_CHANNELS-1:0]                               start_error,
    input logic [            NUM_CHANNELS-1:0][         bmj_pkg::DISP_W-1:0] result_disp,
    input logic [            NUM_CHANNELS-1:0][                        31:0] result_cost,
    input logic [            NUM_CHANNELS-1:0][                        15:0] result_freq,
    input logic [            NUM_CHANNELS-1:0][                        31:0] result_cycles,
    input logic [            NUM_CHANNELS-1:0][bmj_est_pkg::OVF_COUNT_W-1:0] result_fft_ovf,
    input logic [            NUM_CHANNELS-1:0][bmj_est_pkg::OVF_COUNT_W-1:0] result_ifft_ovf,
    input logic [            NUM_CHANNELS-1:0]                               request,
    input logic [            NUM_CHANNELS-1:0]                               grant,
    input logic [            NUM_CHANNELS-1:0]                               capture_write,
    input logic                                                              read_enable,
    input logic                                                              sweep_start,
    input logic                                                              sweep_abort,
    input logic                                                              sweep_done,
    input logic                                                              draining,
    input logic                                                              fft_ovf_live,
    input logic                                                              ifft_ovf_live,
    input logic [bmj_est_pkg::OVF_COUNT_W-1:0]                               fft_ovf_count,
    input logic [bmj_est_pkg::OVF_COUNT_W-1:0]                               ifft_ovf_count,
    input logic                                                              fft_word_current,
    input logic                                                              fft_word_live,
    input logic                                                              ifft_word_current,
    input logic                                                              ifft_word_live
);

  localparam int COUNT_W = 4;
  localparam int SWEEP_LIMIT = 333000;

  // A waiting channel sees at most NUM_CHANNELS - 1 other sweeps. Each holds
  // the grant for at most SWEEP_CLOCKS, or for fewer and then an abort drain,
  // and one clock without a grant follows it. The formal harness proves this
  // form with 6-clock sweeps, and here a sweep takes its limit, counted from
  // the grant and stretched for an engine narrower than 32 lanes.
  localparam int SWEEP_CLOCKS = (ENGINE_LANES < bmj_est_pkg::EST_LANES) ?
      SWEEP_LIMIT * (bmj_est_pkg::EST_LANES / ENGINE_LANES) : SWEEP_LIMIT;
  localparam int WAIT_BOUND = (NUM_CHANNELS - 1) * (SWEEP_CLOCKS + DRAIN_CLOCKS + 2) + 1;
  localparam int WAIT_W = $clog2(WAIT_BOUND + 2);

  // --------------------------------------------------------------------------
  // One grant at a time
  // --------------------------------------------------------------------------
  grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  grant_never_switches :
  assert property (@(posedge clk) disable iff (!rst_n) (grant != '0) |=> (grant == $past(
      grant
  )) || (grant == '0));

  grant_released_by_done_or_drain :
  assert property (@(posedge clk) disable iff (!rst_n) (grant != '0) ##1 (grant == '0) |-> $past(
      sweep_done || draining
  ));

  start_with_new_grant :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_start |-> (grant != '0) && ($past(
      grant
  ) == '0));

  reads_only_with_grant :
  assert property (@(posedge clk) disable iff (!rst_n) read_enable |-> (grant != '0) && !draining);

  // --------------------------------------------------------------------------
  // Abort drain bound
  // --------------------------------------------------------------------------
  abort_only_for_granted_reset :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_abort |-> |(grant & ch_in_reset));

  abort_releases_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_abort |-> ##[1:DRAIN_CLOCKS+1] (grant == '0));

  drain_only_with_grant :
  assert property (@(posedge clk) disable iff (!rst_n) draining |-> (grant != '0));

  // --------------------------------------------------------------------------
  // Saturation counts of a sweep
  // --------------------------------------------------------------------------
  fft_ovf_count_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) fft_ovf_live |-> (fft_ovf_count != '1));

  ifft_ovf_count_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) ifft_ovf_live |-> (ifft_ovf_count != '1));

  // A word of the granted sweep that left a transform outside its pass would
  // be missing from the estimate and from the count
  fft_word_inside_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_word_current && !draining |-> fft_word_live);

  ifft_word_inside_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      ifft_word_current && !draining |-> ifft_word_live);

  // --------------------------------------------------------------------------
  // Round-robin order
  // --------------------------------------------------------------------------
  // next_q is the channel after the last one granted, channel 0 after rst_n.
  // A new grant is out of order when a channel met before it, going round
  // from next_q, was requesting and out of reset in the decision clock.
  localparam int INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  logic [     INDEX_W-1:0] next_q;
  logic [NUM_CHANNELS-1:0] grant_q;
  logic [NUM_CHANNELS-1:0] eligible_q;
  logic [NUM_CHANNELS-1:0] passed_over;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q     <= '0;
      grant_q    <= '0;
      eligible_q <= '0;
    end else begin
      grant_q    <= grant;
      eligible_q <= request & ~ch_in_reset;
      for (int g = 0; g < NUM_CHANNELS; g++) begin
        if (grant[g] && !grant_q[g]) begin
          next_q <= (g == NUM_CHANNELS - 1) ? '0 : INDEX_W'(g + 1);
        end
      end
    end
  end

  always_comb begin
    int grant_distance;
    int other_distance;
    grant_distance = 0;
    other_distance = 0;
    passed_over = '0;
    for (int g = 0; g < NUM_CHANNELS; g++) begin
      if (grant[g] && !grant_q[g]) begin
        grant_distance = (g + NUM_CHANNELS - int'(next_q)) % NUM_CHANNELS;
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          other_distance = (c + NUM_CHANNELS - int'(next_q)) % NUM_CHANNELS;
          passed_over[c] = (other_distance < grant_distance) && eligible_q[c];
        end
      end
    end
  end

  grant_in_round_robin_order :
  assert property (@(posedge clk) disable iff (!rst_n) passed_over == '0);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    // ------------------------------------------------------------------------
    // Capture and request handshakes
    // ------------------------------------------------------------------------
    grant_to_requester :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        grant[c]
    ) |-> $past(
        request[c] && !ch_in_reset[c]
    ));

    request_held_until_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        request[c] && !grant[c] && !ch_in_reset[c] |=> request[c] || grant[c]);

    request_dropped_in_reset :
    assert property (@(posedge clk) disable iff (!rst_n)
        ch_in_reset[c] |=> !request[c] && !busy[c]);

    request_only_when_busy :
    assert property (@(posedge clk) disable iff (!rst_n) request[c] |-> busy[c]);

    capture_write_not_granted :
    assert property (@(posedge clk) disable iff (!rst_n) capture_write[c] |-> busy[c] && !grant[c]);

    start_error_when_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        start[c] && busy[c] && !ch_in_reset[c] |=> start_error[c]);

    start_error_only_when_pending :
    assert property (@(posedge clk) disable iff (!rst_n) start_error[c] |-> $past(
        start[c] && busy[c]
    ));

    // ------------------------------------------------------------------------
    // Results, the only outputs the estimator writes
    // ------------------------------------------------------------------------
    done_for_granted :
    assert property (@(posedge clk) disable iff (!rst_n) done[c] |-> $past(grant[c] && sweep_done));

    results_change_with_done :
    assert property (@(posedge clk) disable iff (!rst_n) !done[c] |-> $stable(
        result_disp[c]
    ) && $stable(
        result_cost[c]
    ) && $stable(
        result_freq[c]
    ) && $stable(
        result_cycles[c]
    ) && $stable(
        result_fft_ovf[c]
    ) && $stable(
        result_ifft_ovf[c]
    ));

    // ------------------------------------------------------------------------
    // Grant bound: a waiting request sees at most NUM_CHANNELS-1 other grants
    // ------------------------------------------------------------------------
    logic [COUNT_W-1:0] others_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        others_q <= '0;
      end else if (!request[c] || grant[c] || ch_in_reset[c]) begin
        others_q <= '0;
      end else if (sweep_start && !grant[c]) begin
        others_q <= others_q + 1'b1;
      end
    end

    grant_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n) others_q <= COUNT_W'(NUM_CHANNELS - 1));

    // Clocks waited, held at WAIT_BOUND + 1
    logic [WAIT_W-1:0] wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= '0;
      end else if (!request[c] || grant[c] || ch_in_reset[c]) begin
        wait_q <= '0;
      end else if (wait_q <= WAIT_W'(WAIT_BOUND)) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    wait_clocks_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q <= WAIT_W'(WAIT_BOUND));
  end

endmodule

bind bmj_est bmj_est_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .DRAIN_CLOCKS(DRAIN_CLOCKS),
    .ENGINE_LANES(ENGINE_LANES)
) u_est_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ch_in_reset(ch_in_reset),
    .start(start),
    .busy(busy),
    .done(done),
    .start_error(start_error),
    .result_disp(result_disp),
    .result_cost(result_cost),
    .result_freq(result_freq),
    .result_cycles(result_cycles),
    .result_fft_ovf(result_fft_ovf),
    .result_ifft_ovf(result_ifft_ovf),
    .request(request),
    .grant(grant),
    .capture_write(capture_write),
    .read_enable(read_enable),
    .sweep_start(sweep_start),
    .sweep_abort(sweep_abort),
    .sweep_done(sweep_done),
    .draining(draining),
    .fft_ovf_live(u_engine.fft_ovf_live),
    .ifft_ovf_live(u_engine.ifft_ovf_live),
    .fft_ovf_count(u_engine.fft_ovf_count_q),
    .ifft_ovf_count(u_engine.ifft_ovf_count_q),
    .fft_word_current(u_engine.fft_out_valid && u_engine.fft_tag.valid &&
                      (u_engine.fft_tag.channel == u_engine.in_channel)),
    .fft_word_live(u_engine.fft_live),
    .ifft_word_current(u_engine.ifft_out_valid && u_engine.ifft_tag.valid &&
                       (u_engine.ifft_tag.channel == u_engine.in_channel)),
    .ifft_word_live(u_engine.cost_tag.valid)
);
