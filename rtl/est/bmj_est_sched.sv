// ============================================================================
// bmj_est_sched.sv
// Round-robin engine grant with abort drain
// ============================================================================

module bmj_est_sched #(
    parameter int NUM_CHANNELS = 4,
    parameter int DRAIN_CLOCKS = 128
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [        NUM_CHANNELS-1:0] in_request,
    input  logic [        NUM_CHANNELS-1:0] in_reset,
    input  logic                            in_sweep_done,
    output logic [        NUM_CHANNELS-1:0] out_grant,
    output logic [$clog2(NUM_CHANNELS)-1:0] out_channel,
    output logic                            out_start,
    output logic                            out_abort,
    output logic                            out_draining
);

  localparam int INDEX_W = $clog2(NUM_CHANNELS);
  localparam int DRAIN_W = $clog2(DRAIN_CLOCKS + 1);

  typedef enum logic [1:0] {
    IDLE,
    SWEEP,
    DRAIN
  } state_e;

  state_e                    state_q;
  logic   [NUM_CHANNELS-1:0] grant_q;
  logic   [     INDEX_W-1:0] channel_q;
  logic   [     INDEX_W-1:0] pointer_q;
  logic   [     DRAIN_W-1:0] drain_count_q;
  logic                      start_q;

  // --------------------------------------------------------------------------
  // Round-robin pick
  // --------------------------------------------------------------------------
  // A channel in reset is never picked, even in the clock before its
  // controller drops the request.
  logic   [NUM_CHANNELS-1:0] eligible;
  logic                      pick_valid;
  logic   [     INDEX_W-1:0] pick_channel;

  assign eligible = in_request & ~in_reset;

  always_comb begin
    logic [INDEX_W-1:0] candidate;
    pick_valid   = 1'b0;
    pick_channel = pointer_q;
    for (int offset = NUM_CHANNELS - 1; offset >= 0; offset--) begin
      candidate = INDEX_W'((int'(pointer_q) + offset) % NUM_CHANNELS);
      if (eligible[candidate]) begin
        pick_valid   = 1'b1;
        pick_channel = candidate;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Grant state
  // --------------------------------------------------------------------------
  logic granted_in_reset;

  assign granted_in_reset = |(grant_q & in_reset);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= IDLE;
      grant_q   <= '0;
      pointer_q <= '0;
      start_q   <= 1'b0;
    end else begin
      start_q <= 1'b0;

      case (state_q)
        IDLE: begin
          if (pick_valid) begin
            state_q <= SWEEP;
            grant_q <= '0;
            grant_q[pick_channel] <= 1'b1;
            pointer_q <= (int'(pick_channel) == NUM_CHANNELS - 1) ? '0 : pick_channel + 1'b1;
            start_q <= 1'b1;
          end
        end
        SWEEP: begin
          if (granted_in_reset) begin
            state_q <= DRAIN;
          end else if (in_sweep_done) begin
            state_q <= IDLE;
            grant_q <= '0;
          end
        end
        default: begin
          if (drain_count_q == '0) begin
            state_q <= IDLE;
            grant_q <= '0;
          end
        end
      endcase
    end
  end

  // The channel index and the drain count have no reset. The index is read
  // only with a grant and the count only in DRAIN, and both load on entry.
  always_ff @(posedge clk) begin
    if ((state_q == IDLE) && pick_valid) begin
      channel_q <= pick_channel;
    end

    if ((state_q == SWEEP) && granted_in_reset) begin
      drain_count_q <= DRAIN_W'(DRAIN_CLOCKS - 1);
    end else if ((state_q == DRAIN) && (drain_count_q != '0)) begin
      drain_count_q <= drain_count_q - 1'b1;
    end
  end

  assign out_grant    = grant_q;
  assign out_channel  = channel_q;
  assign out_start    = start_q;
  assign out_abort    = (state_q == SWEEP) && granted_in_reset;
  assign out_draining = (state_q == DRAIN);

endmodule
