// ============================================================================
// bmj_est_capture.sv
// Snapshot capture controller and capture RAM
// ============================================================================

module bmj_est_capture
  import bmj_pkg::*;
  import bmj_est_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               in_reset,
    input  logic                               in_start,
    input  cpx_t          [         LANES-1:0] in_tap_x,
    input  cpx_t          [         LANES-1:0] in_tap_y,
    input  logic                               in_tap_valid,
    input  logic                               in_grant,
    input  logic                               in_read_enable,
    input  logic          [CAPTURE_ADDR_W-1:0] in_read_address,
    output capture_word_t                      out_read_data,
    output logic                               out_request,
    output logic                               out_busy,
    output logic                               out_start_error,
    output logic                               out_write
);

  typedef enum logic [2:0] {
    IDLE,
    WAIT_FREE,
    CAPTURE,
    REQUEST,
    SWEEP
  } state_e;

  // Tap sample to the capture format, rounded half up and saturated
  localparam logic signed [SAMPLE_W:0] ROUND_HALF = (SAMPLE_W + 1)'(1 << (CAPTURE_SHIFT - 1));
  localparam logic signed [SAMPLE_W:0] LIMIT_HIGH = (SAMPLE_W + 1)'(NARROW_MAX);
  localparam logic signed [SAMPLE_W:0] LIMIT_LOW = (SAMPLE_W + 1)'(NARROW_MIN);

  function automatic logic signed [NARROW_W-1:0] narrow(logic signed [SAMPLE_W-1:0] value);
    logic signed [SAMPLE_W:0] rounded;
    rounded = ((SAMPLE_W + 1)'(value) + ROUND_HALF) >>> CAPTURE_SHIFT;
    if (rounded > LIMIT_HIGH) begin
      return NARROW_W'(NARROW_MAX);
    end else if (rounded < LIMIT_LOW) begin
      return NARROW_W'(NARROW_MIN);
    end
    return rounded[NARROW_W-1:0];
  endfunction

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------
  state_e                      state_q;
  state_e                      state_next;
  logic   [CAPTURE_ADDR_W-1:0] write_address_q;
  logic                        write_s1;
  logic                        start_error_q;
  logic                        capture_write;
  logic                        capture_last;

  assign capture_write = write_s1;
  assign capture_last  = capture_write && (write_address_q == CAPTURE_ADDR_W'(CAPTURE_WORDS - 1));

  always_comb begin
    state_next = state_q;
    if (in_reset) begin
      state_next = IDLE;
    end else begin
      case (state_q)
        IDLE: begin
          if (in_start) begin
            state_next = in_grant ? WAIT_FREE : CAPTURE;
          end
        end
        WAIT_FREE: begin
          if (!in_grant) begin
            state_next = CAPTURE;
          end
        end
        CAPTURE: begin
          if (capture_last) begin
            state_next = REQUEST;
          end
        end
        REQUEST: begin
          if (in_grant) begin
            state_next = SWEEP;
          end
        end
        default: begin
          if (!in_grant) begin
            state_next = IDLE;
          end
        end
      endcase
    end
  end

  // The request and busy outputs have registers of their own, so that the
  // state's clear arc does not reach the scheduler or the ports. Each loads
  // its decode of the next state and so always equals that of the state.
  logic request_q;
  logic busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= IDLE;
      request_q     <= 1'b0;
      busy_q        <= 1'b0;
      start_error_q <= 1'b0;
    end else begin
      state_q       <= state_next;
      request_q     <= (state_next == REQUEST);
      busy_q        <= (state_next != IDLE);
      start_error_q <= !in_reset && in_start && (state_q != IDLE);
    end
  end

  // The tap register's enable reads a copy of the state without reset, so
  // that no clear arc starts the enable of the whole tap word. The copy loads
  // what the state loads, so the two agree from the first edge after the
  // release. Before that edge the copy can differ, but the tap word it loads
  // then is never written, because the write strobe reads the state itself.
  (* keep *) state_e state_copy_q;

  always_ff @(posedge clk) begin
    state_copy_q <= state_next;
  end

  // The write address has no reset. It is read only in CAPTURE, which every
  // path enters through IDLE, where it loads zero.
  always_ff @(posedge clk) begin
    if (in_reset || (state_q == IDLE)) begin
      write_address_q <= '0;
    end else if (state_q == CAPTURE) begin
      // An invalid word restarts the snapshot
      if (capture_write) begin
        write_address_q <= write_address_q + 1'b1;
      end else begin
        write_address_q <= '0;
      end
    end
  end

  // The write strobe has no reset, so that no clear arc reaches the RAM pins.
  // A tap word taken in CAPTURE is written in the next clock if the controller
  // stays in CAPTURE. The strobe is low from the first edge in reset, because
  // the state is then IDLE.
  always_ff @(posedge clk) begin
    write_s1 <= !in_reset && (state_q == CAPTURE) && in_tap_valid && !capture_last;
  end

  assign out_request     = request_q;
  assign out_busy        = busy_q;
  assign out_start_error = start_error_q;
  assign out_write       = capture_write;

  // --------------------------------------------------------------------------
  // Tap register
  // --------------------------------------------------------------------------
  capture_word_t tap_word_s1;

  always_ff @(posedge clk) begin
    if (state_copy_q == CAPTURE) begin
      for (int s = 0; s < LANES; s++) begin
        tap_word_s1[0][s].re <= narrow(in_tap_x[s].re);
        tap_word_s1[0][s].im <= narrow(in_tap_x[s].im);
        tap_word_s1[1][s].re <= narrow(in_tap_y[s].re);
        tap_word_s1[1][s].im <= narrow(in_tap_y[s].im);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Capture RAM
  // --------------------------------------------------------------------------
  // The engine reads only while this channel holds the grant, and the
  // controller writes only in CAPTURE, which it never enters with the grant.
  logic [CAPTURE_WORD_W-1:0] ram_read_data;

  bmj_ram_sp #(
      .DEPTH(CAPTURE_WORDS),
      .WIDTH(CAPTURE_WORD_W)
  ) u_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_enable    (capture_write || in_read_enable),
      .in_write     (capture_write),
      .in_address   (capture_write ? write_address_q : in_read_address),
      .in_write_data(tap_word_s1),
      .out_read_data(ram_read_data)
  );

  assign out_read_data = ram_read_data;

endmodule
