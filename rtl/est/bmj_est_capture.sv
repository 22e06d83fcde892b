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
  logic   [CAPTURE_ADDR_W-1:0] write_address_q;
  logic                        write_s1;
  logic                        start_error_q;
  logic                        capture_write;
  logic                        capture_last;

  assign capture_write = write_s1;
  assign capture_last  = capture_write && (write_address_q == CAPTURE_ADDR_W'(CAPTURE_WORDS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= IDLE;
      start_error_q <= 1'b0;
    end else if (in_reset) begin
      state_q       <= IDLE;
      start_error_q <= 1'b0;
    end else begin
      start_error_q <= in_start && (state_q != IDLE);

      case (state_q)
        IDLE: begin
          if (in_start) begin
            state_q <= in_grant ? WAIT_FREE : CAPTURE;
          end
        end
        WAIT_FREE: begin
          if (!in_grant) begin
            state_q <= CAPTURE;
          end
        end
        CAPTURE: begin
          if (capture_last) begin
            state_q <= REQUEST;
          end
        end
        REQUEST: begin
          if (in_grant) begin
            state_q <= SWEEP;
          end
        end
        default: begin
          if (!in_grant) begin
            state_q <= IDLE;
          end
        end
      endcase
    end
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

  assign out_request     = (state_q == REQUEST);
  assign out_busy        = (state_q != IDLE);
  assign out_start_error = start_error_q;
  assign out_write       = capture_write;

  // --------------------------------------------------------------------------
  // Tap register
  // --------------------------------------------------------------------------
  capture_word_t tap_word_s1;

  always_ff @(posedge clk) begin
    if (state_q == CAPTURE) begin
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
