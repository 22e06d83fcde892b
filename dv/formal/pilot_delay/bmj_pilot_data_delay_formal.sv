// ============================================================================
// bmj_pilot_data_delay_formal.sv
// Exact delay of the pilot data delay
// ============================================================================

module bmj_pilot_data_delay_formal #(
    parameter int WIDTH  = bmj_pkg::SYMS * (4 * bmj_pkg::SAMPLE_W + bmj_pkg::PHASE_W),
    parameter int STAGES = 18
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] in_data
);

  localparam int COUNT_W = $clog2(STAGES + 1);

  // Buffer geometry and pointer groups, as in the unit
  localparam int LEAD = STAGES - 2;
  localparam int DEPTH = 2 ** $clog2(LEAD + 1);
  localparam int ADDRESS_W = $clog2(DEPTH);
  localparam int GROUP_W = 10 * 64;
  localparam int GROUPS = (WIDTH + GROUP_W - 1) / GROUP_W;

  // --------------------------------------------------------------------------
  // Design under proof
  // --------------------------------------------------------------------------
  logic [WIDTH-1:0] out_data;

  bmj_pilot_data_delay #(
      .WIDTH (WIDTH),
      .STAGES(STAGES)
  ) u_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_data),
      .out_data(out_data)
  );

  // --------------------------------------------------------------------------
  // Start in reset
  // --------------------------------------------------------------------------
  logic initial_q = 1'b1;

  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  always_comb begin
    if (initial_q) assume (!rst_n);
  end

  // --------------------------------------------------------------------------
  // Reference delay line
  // --------------------------------------------------------------------------
  // Stage s holds the word that entered s + 1 clocks ago. The count restarts
  // with every reset, so a word is compared only if it entered after the
  // last reset ended.
  logic [COUNT_W-1:0]            ref_count_q;
  logic [ STAGES-1:0][WIDTH-1:0] ref_data_q;
  logic                          ref_live;
  logic                          ref_reset_again_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count_q <= '0;
    end else if (ref_count_q < COUNT_W'(STAGES)) begin
      ref_count_q <= ref_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    ref_data_q <= {ref_data_q[STAGES-2:0], in_data};
    if (!initial_q && !rst_n) ref_reset_again_q <= 1'b1;
    if (initial_q) ref_reset_again_q <= 1'b0;
  end

  assign ref_live = (ref_count_q == COUNT_W'(STAGES));

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!initial_q && rst_n) begin
      // Every word that entered out of reset leaves exactly STAGES clocks later
      if (ref_live) assert (out_data == ref_data_q[STAGES-1]);

      // Pointer helpers, so that induction closes
      for (int group = 0; group < GROUPS; group++) begin
        assert (u_delay.read_enable_q[group] == (ref_count_q != '0));
        assert (u_delay.write_address_q[group] == u_delay.write_address_q[0]);
        assert (u_delay.read_address_q[group]
                == u_delay.write_address_q[group] + ADDRESS_W'(DEPTH - LEAD));
      end

      // A compared word, and one compared after a reset in mid-run
      cover (ref_live);
      cover (ref_live && ref_reset_again_q);
    end
  end

endmodule
