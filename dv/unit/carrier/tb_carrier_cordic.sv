// ============================================================================
// tb_carrier_cordic.sv
// Vector-driven testbench for the shared vectoring CORDIC
// ============================================================================

module tb_carrier_cordic;

  // --------------------------------------------------------------------------
  // Settings of the three users and a wide angle
  // --------------------------------------------------------------------------
  localparam int USERS = 4;
  localparam int MAX_W = 64;
  localparam int IN_W[USERS] = '{27, 58, 36, 27};
  localparam int ANGLE_W[USERS] = '{24, 16, 16, 24};
  localparam int ITERATIONS[USERS] = '{22, 17, 18, 22};
  localparam int GUARD_W[USERS] = '{2, 0, 0, 0};
  localparam int ANGLE_GUARD_W[USERS] = '{0, 4, 4, 4};

  logic                               clk;
  logic                               rst_n;
  logic                               in_valid;
  logic signed [USERS-1:0][MAX_W-1:0] in_re;
  logic signed [USERS-1:0][MAX_W-1:0] in_im;
  logic        [USERS-1:0]            out_valid;
  logic        [USERS-1:0][MAX_W-1:0] out_angle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  for (genvar u = 0; u < USERS; u++) begin : g_user
    logic [ANGLE_W[u]-1:0] angle;

    bmj_cordic_vec #(
        .IN_W         (IN_W[u]),
        .ANGLE_W      (ANGLE_W[u]),
        .ITERATIONS   (ITERATIONS[u]),
        .GUARD_W      (GUARD_W[u]),
        .ANGLE_GUARD_W(ANGLE_GUARD_W[u])
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_re    (in_re[u][IN_W[u]-1:0]),
        .in_im    (in_im[u][IN_W[u]-1:0]),
        .out_valid(out_valid[u]),
        .out_angle(angle)
    );

    assign out_angle[u] = MAX_W'(angle);
  end

  // --------------------------------------------------------------------------
  // Vectors
  // --------------------------------------------------------------------------
  // One input line per clock: valid, then re and im of each user. Output
  // line m holds the outputs after clock edge m - 1.
  int    in_fd;
  int    out_fd;
  string in_name;
  string out_name;
  int    fields;
  logic  valid_word;
  longint re_word[USERS];
  longint im_word[USERS];

  initial begin
    if (!$value$plusargs("in=%s", in_name) || !$value$plusargs("out=%s", out_name)) begin
      $fatal(1, "testbench needs +in=FILE and +out=FILE");
    end
    in_fd  = $fopen(in_name, "r");
    out_fd = $fopen(out_name, "w");
    if (in_fd == 0 || out_fd == 0) begin
      $fatal(1, "cannot open the vector files");
    end
    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_re    = '0;
    in_im    = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    forever begin
      fields = $fscanf(
          in_fd,
          "%h %h %h %h %h %h %h %h %h\n",
          valid_word,
          re_word[0],
          im_word[0],
          re_word[1],
          im_word[1],
          re_word[2],
          im_word[2],
          re_word[3],
          im_word[3]
      );
      if (fields != 9) begin
        if (fields > 0) begin
          $fatal(1, "bad vector line in %s", in_name);
        end
        break;
      end
      @(negedge clk);
      $fwrite(out_fd, "%b %h %h %h %h\n", out_valid, out_angle[0], out_angle[1], out_angle[2],
              out_angle[3]);
      in_valid = valid_word;
      for (int u = 0; u < USERS; u++) begin
        in_re[u] = re_word[u];
        in_im[u] = im_word[u];
      end
    end
    $fclose(in_fd);
    $fclose(out_fd);
    $finish;
  end

endmodule
