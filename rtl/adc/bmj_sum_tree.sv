// ============================================================================
// bmj_sum_tree.sv
// Pipelined signed adder tree with a tag
// ============================================================================

module bmj_sum_tree #(
    parameter int TERMS = 128,
    parameter int IN_W  = 16,
    parameter int TAG_W = 1
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic        [             TERMS-1:0][IN_W-1:0] in_terms,
    input  logic        [             TAG_W-1:0]           in_tag,
    output logic signed [IN_W+$clog2(TERMS)-1:0]           out_sum,
    output logic        [             TAG_W-1:0]           out_tag
);

  localparam int LEVELS = $clog2(TERMS);
  localparam int WIDTH = 1 << LEVELS;
  localparam int LATENCY = (LEVELS + 1) / 2;

  // --------------------------------------------------------------------------
  // Adder levels, registered after every second level and after the last
  // --------------------------------------------------------------------------
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int COUNT = WIDTH >> level;
    localparam int NODE_W = IN_W + level;

    logic signed [NODE_W-1:0] node_sum[COUNT];

    if (level == 0) begin : g_leaf
      for (genvar i = 0; i < COUNT; i++) begin : g_term
        if (i < TERMS) begin : g_used
          assign node_sum[i] = $signed(in_terms[i]);
        end else begin : g_pad
          assign node_sum[i] = '0;
        end
      end
    end else begin : g_node
      logic signed [NODE_W-1:0] node_sum_d[COUNT];

      for (genvar i = 0; i < COUNT; i++) begin : g_add
        assign node_sum_d[i] = NODE_W'(g_level[level-1].node_sum[2*i])
            + NODE_W'(g_level[level-1].node_sum[2*i+1]);
      end

      if ((level % 2 == 0) || (level == LEVELS)) begin : g_reg
        always_ff @(posedge clk) begin
          node_sum <= node_sum_d;
        end
      end else begin : g_wire
        assign node_sum = node_sum_d;
      end
    end
  end

  assign out_sum = g_level[LEVELS].node_sum[0];

  // --------------------------------------------------------------------------
  // Tag beside the tree
  // --------------------------------------------------------------------------
  bmj_delay_ctl #(
      .WIDTH (TAG_W),
      .STAGES(LATENCY)
  ) u_tag_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_tag),
      .out_data(out_tag)
  );

endmodule
