// ============================================================================
// bmj_fft_tb_chain.sv
// Framer, FFT, IFFT and discard at unit gain
// ============================================================================

// X runs through both transforms. Y skips them through a plain delay of the
// same length, so the framer and discard alone decide its output.
module bmj_fft_tb_chain #(
    parameter int POINTS = 1024
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  start,
    input  var string directory,
    output logic  done,
    output int    errors
);

  import bmj_pkg::*;
  import bmj_fft_pkg::*;

  localparam int FFT_LAT = fft_latency(POINTS, FFT_LANES, 1'b0);
  localparam int IFFT_LAT = fft_latency(POINTS, FFT_LANES, 1'b1);
  localparam int MULT_LAT = LAT_CD_MULT;
  localparam int SPAN_LAT = FFT_LAT + MULT_LAT + IFFT_LAT;
  localparam int TOTAL_LAT = framer_latency(POINTS) + SPAN_LAT + discard_latency(POINTS);
  localparam int DRAIN = TOTAL_LAT + 16;

  string             prefix;
  int                in_file;
  int                out_file;
  int                cycle;
  int                drain_count;
  logic              player_done;
  logic              chain_reset;
  logic              chain_rst_n;

  // ----------------------------------------------------------------------------
  // Player
  // ----------------------------------------------------------------------------
  side_t             in_side;
  cpx_t  [LANES-1:0] in_x;
  cpx_t  [LANES-1:0] in_y;

  initial begin
    prefix      = $sformatf("%s/chain_p%0d", directory, POINTS);
    in_side     = SIDE_IDLE;
    in_x        = '0;
    in_y        = '0;
    in_file     = 0;
    out_file    = 0;
    cycle       = 0;
    drain_count = 0;
    player_done = 1'b0;
    chain_reset = 1'b0;
    done        = 1'b0;
    errors      = 0;
  end

  // Line: valid, first, shift, inverse shift, mu, chain reset, 128 X words,
  // 128 Y words
  always @(negedge clk) begin
    int          count;
    logic [31:0] field;
    if (start && !player_done) begin
      if (in_file == 0) begin
        in_file = $fopen({prefix, ".in"}, "r");
        if (in_file == 0) begin
          $error("cannot open %s.in", prefix);
          errors++;
          player_done = 1'b1;
        end
      end
      if (in_file != 0) begin
        count = $fscanf(in_file, "%h", field);
        if (count != 1) begin
          in_side     = SIDE_IDLE;
          in_x        = '0;
          in_y        = '0;
          chain_reset = 1'b0;
          player_done = 1'b1;
          $fclose(in_file);
        end else begin
          in_side            = SIDE_IDLE;
          in_side.valid      = field[0];
          count              = $fscanf(in_file, "%h", field);
          in_side.first      = field[0];
          count              = $fscanf(in_file, "%h", field);
          in_side.fft_shift  = field[LOG2N_MAX-1:0];
          count              = $fscanf(in_file, "%h", field);
          in_side.ifft_shift = field[LOG2N_MAX-1:0];
          count              = $fscanf(in_file, "%h", field);
          in_side.mu         = field[MU_W-1:0];
          count              = $fscanf(in_file, "%h", field);
          chain_reset        = field[0];
          for (int lane = 0; lane < LANES; lane++) begin
            count      = $fscanf(in_file, "%h", field);
            in_x[lane] = field;
          end
          for (int lane = 0; lane < LANES; lane++) begin
            count      = $fscanf(in_file, "%h", field);
            in_y[lane] = field;
          end
          if (count != 1) begin
            $error("short line in %s.in", prefix);
            errors++;
          end
        end
      end
    end
  end

  // A reset of the whole chain in mid-traffic comes from the vectors
  assign chain_rst_n = rst_n & ~chain_reset;

  // ----------------------------------------------------------------------------
  // Framer
  // ----------------------------------------------------------------------------
  cpx_t  [FFT_LANES-1:0] framer_fft_x_s0;
  cpx_t  [FFT_LANES-1:0] framer_fft_y_s0;
  side_t                 framer_fft_side_s0;

  bmj_os_framer #(
      .POINTS(POINTS)
  ) u_framer (
      .clk     (clk),
      .rst_n   (chain_rst_n),
      .in_x    (in_x),
      .in_y    (in_y),
      .in_side (in_side),
      .out_x   (framer_fft_x_s0),
      .out_y   (framer_fft_y_s0),
      .out_side(framer_fft_side_s0)
  );

  // ----------------------------------------------------------------------------
  // Transforms on X, delays on Y and the sideband
  // ----------------------------------------------------------------------------
  cpx_t  [FFT_LANES-1:0] fft_mult_x_s0;
  logic                  fft_mult_valid_s0;
  logic                  fft_mult_first_s0;
  logic                  fft_mult_ovf_s0;
  side_t                 fft_mult_side_s0;
  cpx_t  [FFT_LANES-1:0] mult_ifft_x_s0;
  side_t                 mult_ifft_side_s0;
  cpx_t  [FFT_LANES-1:0] ifft_discard_x_s0;
  cpx_t  [FFT_LANES-1:0] ifft_discard_y_s0;
  logic                  ifft_discard_valid_s0;
  logic                  ifft_discard_first_s0;
  logic                  ifft_discard_ovf_s0;
  side_t                 ifft_discard_side_s0;

  bmj_fft #(
      .POINTS (POINTS),
      .LANES  (FFT_LANES),
      .INVERSE(1'b0)
  ) u_fft (
      .clk      (clk),
      .rst_n    (chain_rst_n),
      .in_valid (framer_fft_side_s0.valid),
      .in_first (framer_fft_side_s0.first),
      .in_shift (framer_fft_side_s0.fft_shift),
      .in_data  (framer_fft_x_s0),
      .out_valid(fft_mult_valid_s0),
      .out_first(fft_mult_first_s0),
      .out_ovf  (fft_mult_ovf_s0),
      .out_data (fft_mult_x_s0)
  );

  bmj_delay_ctl #(
      .WIDTH ($bits(side_t)),
      .STAGES(FFT_LAT)
  ) u_fft_side (
      .clk     (clk),
      .rst_n   (chain_rst_n),
      .in_data (framer_fft_side_s0),
      .out_data(fft_mult_side_s0)
  );

  // Unity dispersion filter stand-in
  bmj_delay #(
      .WIDTH ($bits(fft_mult_x_s0)),
      .STAGES(MULT_LAT)
  ) u_mult_x (
      .clk     (clk),
      .in_data (fft_mult_x_s0),
      .out_data(mult_ifft_x_s0)
  );

  bmj_delay_ctl #(
      .WIDTH ($bits(side_t)),
      .STAGES(MULT_LAT)
  ) u_mult_side (
      .clk     (clk),
      .rst_n   (chain_rst_n),
      .in_data (fft_mult_side_s0),
      .out_data(mult_ifft_side_s0)
  );

  bmj_fft #(
      .POINTS (POINTS),
      .LANES  (FFT_LANES),
      .INVERSE(1'b1)
  ) u_ifft (
      .clk      (clk),
      .rst_n    (chain_rst_n),
      .in_valid (mult_ifft_side_s0.valid),
      .in_first (mult_ifft_side_s0.first),
      .in_shift (mult_ifft_side_s0.ifft_shift),
      .in_data  (mult_ifft_x_s0),
      .out_valid(ifft_discard_valid_s0),
      .out_first(ifft_discard_first_s0),
      .out_ovf  (ifft_discard_ovf_s0),
      .out_data (ifft_discard_x_s0)
  );

  bmj_delay_ctl #(
      .WIDTH ($bits(side_t)),
      .STAGES(IFFT_LAT)
  ) u_ifft_side (
      .clk     (clk),
      .rst_n   (chain_rst_n),
      .in_data (mult_ifft_side_s0),
      .out_data(ifft_discard_side_s0)
  );

  bmj_delay #(
      .WIDTH ($bits(framer_fft_y_s0)),
      .STAGES(SPAN_LAT)
  ) u_span_y (
      .clk     (clk),
      .in_data (framer_fft_y_s0),
      .out_data(ifft_discard_y_s0)
  );

  // ----------------------------------------------------------------------------
  // Discard
  // ----------------------------------------------------------------------------
  cpx_t  [LANES-1:0] out_x;
  cpx_t  [LANES-1:0] out_y;
  side_t             out_side;

  bmj_os_discard #(
      .POINTS(POINTS)
  ) u_discard (
      .clk     (clk),
      .rst_n   (chain_rst_n),
      .in_x    (ifft_discard_x_s0),
      .in_y    (ifft_discard_y_s0),
      .in_side (ifft_discard_side_s0),
      .out_x   (out_x),
      .out_y   (out_y),
      .out_side(out_side)
  );

  // ----------------------------------------------------------------------------
  // Recorder and alignment checks
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (start && !done) begin
      if (out_file == 0) begin
        out_file = $fopen({prefix, ".out"}, "w");
        $fwrite(out_file, "latency %0d\n", TOTAL_LAT);
      end
      $fwrite(out_file, "%0d %0d %0d %0d %0d %0d %0d %0d", cycle, out_side.valid, out_side.first,
              out_side.fft_shift, out_side.ifft_shift, $unsigned(out_side.mu), fft_mult_ovf_s0,
              ifft_discard_ovf_s0);
      for (int lane = 0; lane < LANES; lane++) begin
        $fwrite(out_file, " %08h", out_x[lane]);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        $fwrite(out_file, " %08h", out_y[lane]);
      end
      $fwrite(out_file, "\n");

      // The transforms' own marks agree with the sideband around them
      if ((fft_mult_valid_s0 !== fft_mult_side_s0.valid)
          || (fft_mult_first_s0 !== fft_mult_side_s0.first)
          || (ifft_discard_valid_s0 !== ifft_discard_side_s0.valid)
          || (ifft_discard_first_s0 !== ifft_discard_side_s0.first)) begin
        $error("chain p%0d cycle %0d: transform marks off the sideband", POINTS, cycle);
        errors++;
      end

      cycle++;
      if (player_done) begin
        drain_count++;
        if (drain_count == DRAIN) begin
          $fclose(out_file);
          done = 1'b1;
        end
      end
    end
  end

endmodule
