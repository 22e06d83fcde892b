// ============================================================================
// bmj_fft_tb_unit.sv
// Forward, inverse and round-trip FFTs of one size
// ============================================================================

module bmj_fft_tb_unit #(
    parameter int POINTS = 1024,
    parameter int LANES  = 256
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

  localparam int CLOCKS = POINTS / LANES;
  localparam int LATENCY = fft_latency(POINTS, LANES, 1'b0);
  localparam int DRAIN = 3 * LATENCY + 2 * CLOCKS + 8;

  typedef enum int {
    KIND_FWD = 0,
    KIND_INV = 1,
    KIND_RT  = 2
  } kind_e;

  string       prefix;
  int          drain_count;
  logic  [2:0] player_done;
  int          player_errors[3];

  initial begin
    prefix = $sformatf("%s/p%0d_l%0d", directory, POINTS, LANES);
  end

  // ----------------------------------------------------------------------------
  // Players
  // ----------------------------------------------------------------------------
  logic                 in_valid [3];
  logic                 in_first [3];
  logic [LOG2N_MAX-1:0] in_shift [3];
  logic [LOG2N_MAX-1:0] in_ishift[3];
  cpx_t [    LANES-1:0] in_data  [3];

  for (genvar kind = 0; kind < 3; kind++) begin : g_player
    string path;
    initial begin
      path = (kind == KIND_FWD) ? "_fwd.in" : (kind == KIND_INV) ? "_inv.in" : "_rt.in";
    end
    bmj_fft_tb_player #(
        .LANES(LANES)
    ) u_player (
        .clk       (clk),
        .start     (start),
        .path      ({prefix, path}),
        .out_valid (in_valid[kind]),
        .out_first (in_first[kind]),
        .out_shift (in_shift[kind]),
        .out_ishift(in_ishift[kind]),
        .out_data  (in_data[kind]),
        .done      (player_done[kind]),
        .errors    (player_errors[kind])
    );
  end

  // ----------------------------------------------------------------------------
  // Transforms
  // ----------------------------------------------------------------------------
  logic                 out_valid     [      4];
  logic                 out_first     [      4];
  logic                 out_ovf       [      4];
  cpx_t [    LANES-1:0] out_data      [      4];
  logic [LOG2N_MAX-1:0] rt_ishift_line[LATENCY];

  bmj_fft #(
      .POINTS (POINTS),
      .LANES  (LANES),
      .INVERSE(1'b0)
  ) u_fwd (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid[KIND_FWD]),
      .in_first (in_first[KIND_FWD]),
      .in_shift (in_shift[KIND_FWD]),
      .in_data  (in_data[KIND_FWD]),
      .out_valid(out_valid[0]),
      .out_first(out_first[0]),
      .out_ovf  (out_ovf[0]),
      .out_data (out_data[0])
  );

  bmj_fft #(
      .POINTS (POINTS),
      .LANES  (LANES),
      .INVERSE(1'b1)
  ) u_inv (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid[KIND_INV]),
      .in_first (in_first[KIND_INV]),
      .in_shift (in_shift[KIND_INV]),
      .in_data  (in_data[KIND_INV]),
      .out_valid(out_valid[1]),
      .out_first(out_first[1]),
      .out_ovf  (out_ovf[1]),
      .out_data (out_data[1])
  );

  bmj_fft #(
      .POINTS (POINTS),
      .LANES  (LANES),
      .INVERSE(1'b0)
  ) u_rt_fwd (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid[KIND_RT]),
      .in_first (in_first[KIND_RT]),
      .in_shift (in_shift[KIND_RT]),
      .in_data  (in_data[KIND_RT]),
      .out_valid(out_valid[2]),
      .out_first(out_first[2]),
      .out_ovf  (out_ovf[2]),
      .out_data (out_data[2])
  );

  // Inverse schedule travels beside the forward transform
  always_ff @(posedge clk) begin
    rt_ishift_line[0] <= in_ishift[KIND_RT];
    for (int stage = 1; stage < LATENCY; stage++) begin
      rt_ishift_line[stage] <= rt_ishift_line[stage-1];
    end
  end

  bmj_fft #(
      .POINTS (POINTS),
      .LANES  (LANES),
      .INVERSE(1'b1)
  ) u_rt_inv (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_valid[2]),
      .in_first (out_first[2]),
      .in_shift (rt_ishift_line[LATENCY-1]),
      .in_data  (out_data[2]),
      .out_valid(out_valid[3]),
      .out_first(out_first[3]),
      .out_ovf  (out_ovf[3]),
      .out_data (out_data[3])
  );

  // ----------------------------------------------------------------------------
  // Recorders and mark checks
  // ----------------------------------------------------------------------------
  // Marks and outputs are both sampled before the rising edge, as the
  // transforms and the next unit see them, so the expected mark is
  // line[LATENCY-1].
  int cycle;
  int out_file[4];
  logic mark_valid_line[4][LATENCY];
  logic mark_first_line[4][LATENCY];
  int block_word[4];

  initial begin
    for (int recorder = 0; recorder < 4; recorder++) begin
      out_file[recorder]   = 0;
      block_word[recorder] = CLOCKS;
      for (int stage = 0; stage < LATENCY; stage++) begin
        mark_valid_line[recorder][stage] = 1'b0;
        mark_first_line[recorder][stage] = 1'b0;
      end
    end
    cycle       = 0;
    errors      = 0;
    drain_count = 0;
    done        = 1'b0;
  end

  // Held clear until the transforms leave reset
  always @(posedge clk) begin
    for (int recorder = 0; recorder < 4; recorder++) begin
      for (int stage = LATENCY - 1; stage > 0; stage--) begin
        mark_valid_line[recorder][stage] <= mark_valid_line[recorder][stage-1];
        mark_first_line[recorder][stage] <= mark_first_line[recorder][stage-1];
      end
    end
    mark_valid_line[0][0] <= in_valid[KIND_FWD];
    mark_first_line[0][0] <= in_first[KIND_FWD];
    mark_valid_line[1][0] <= in_valid[KIND_INV];
    mark_first_line[1][0] <= in_first[KIND_INV];
    mark_valid_line[2][0] <= in_valid[KIND_RT];
    mark_first_line[2][0] <= in_first[KIND_RT];
    mark_valid_line[3][0] <= out_valid[2];
    mark_first_line[3][0] <= out_first[2];
    if (!rst_n) begin
      for (int recorder = 0; recorder < 4; recorder++) begin
        for (int stage = 0; stage < LATENCY; stage++) begin
          mark_valid_line[recorder][stage] <= 1'b0;
          mark_first_line[recorder][stage] <= 1'b0;
        end
      end
    end
  end

  function automatic string out_name(int recorder);
    case (recorder)
      0:       return "_fwd.out";
      1:       return "_inv.out";
      2:       return "_rtf.out";
      default: return "_rt.out";
    endcase
  endfunction

  always @(posedge clk) begin
    if (start && !done) begin
      for (int recorder = 0; recorder < 4; recorder++) begin
        if (out_file[recorder] == 0) begin
          out_file[recorder] = $fopen({prefix, out_name(recorder)}, "w");
          $fwrite(out_file[recorder], "latency %0d\n", (recorder == 3) ? 2 * LATENCY : LATENCY);
        end

        $fwrite(out_file[recorder], "%0d %0d %0d %0d", cycle, out_valid[recorder],
                out_first[recorder], out_ovf[recorder]);
        for (int lane = 0; lane < LANES; lane++) begin
          $fwrite(out_file[recorder], " %08h", out_data[recorder][lane]);
        end
        $fwrite(out_file[recorder], "\n");

        // Marks come out exactly fft_latency() after they went in
        if ((out_valid[recorder] !== mark_valid_line[recorder][LATENCY-1])
            || (out_first[recorder] !== mark_first_line[recorder][LATENCY-1])) begin
          $error("p%0d_l%0d output %0d cycle %0d: marks %b%b, expected %b%b", POINTS, LANES,
                 recorder, cycle, out_valid[recorder], out_first[recorder],
                 mark_valid_line[recorder][LATENCY-1], mark_first_line[recorder][LATENCY-1]);
          errors++;
        end

        // Saturation flag only with the last word of a block
        if (out_first[recorder]) begin
          block_word[recorder] = 0;
        end else if (block_word[recorder] < CLOCKS) begin
          block_word[recorder]++;
        end
        if (out_ovf[recorder] && (block_word[recorder] != CLOCKS - 1)) begin
          $error("p%0d_l%0d output %0d cycle %0d: ovf away from a block's last word", POINTS,
                 LANES, recorder, cycle);
          errors++;
        end
      end

      cycle++;
      if (&player_done) begin
        drain_count++;
        if (drain_count == DRAIN) begin
          errors += player_errors[0] + player_errors[1] + player_errors[2];
          for (int recorder = 0; recorder < 4; recorder++) begin
            $fclose(out_file[recorder]);
          end
          done = 1'b1;
        end
      end
    end
  end

endmodule
