// ============================================================================
// bmj_pilot_scan_tree.sv
// Dwell sum and winner of the correlator magnitudes
// ============================================================================

// Ties go to the lower index, so the right branch wins only when strictly
// larger. Registers follow levels 2, 4, 6 and 7.
module bmj_pilot_scan_tree
  import bmj_pilot_pkg::*;
#(
    parameter int TERMS = PILOT_CORRELATORS,
    parameter int TAG_W = 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  logic [        TAG_W-1:0] in_tag,
    input  logic [        MAG_W-1:0] in_mag   [TERMS],
    output logic                     out_valid,
    output logic [        TAG_W-1:0] out_tag,
    output logic [  DWELL_SUM_W-1:0] out_sum,
    output logic [        MAG_W-1:0] out_mag,
    output logic [$clog2(TERMS)-1:0] out_index
);

  localparam int LEVELS = $clog2(TERMS);
  localparam int INDEX_W = LEVELS;
  localparam int STAGES = (LEVELS + 1) / 2;

  if ((TERMS != (1 << LEVELS)) || (MAG_W + LEVELS > DWELL_SUM_W)) begin : g_bad_terms
    $error("bmj_pilot_scan_tree: TERMS must be a power of 2 whose sum fits DWELL_SUM_W");
  end

  // --------------------------------------------------------------------------
  // Valid and tag beside the tree
  // --------------------------------------------------------------------------
  logic [STAGES-1:0]            stage_valid_q;
  logic [STAGES-1:0][TAG_W-1:0] stage_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      stage_tag_q   <= '0;
    end else begin
      stage_valid_q[0] <= in_valid;
      stage_tag_q[0]   <= in_tag;
      for (int s = 1; s < STAGES; s++) begin
        stage_valid_q[s] <= stage_valid_q[s-1];
        stage_tag_q[s]   <= stage_tag_q[s-1];
      end
    end
  end

  assign out_valid = stage_valid_q[STAGES-1];
  assign out_tag   = stage_tag_q[STAGES-1];

  // --------------------------------------------------------------------------
  // Adder and compare levels
  // --------------------------------------------------------------------------
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int COUNT = TERMS >> level;
    localparam int SUM_W = MAG_W + level;

    logic [  SUM_W-1:0] node_sum  [COUNT];
    logic [  MAG_W-1:0] node_mag  [COUNT];
    logic [INDEX_W-1:0] node_index[COUNT];

    if (level == 0) begin : g_leaf
      for (genvar i = 0; i < COUNT; i++) begin : g_term
        assign node_sum[i]   = in_mag[i];
        assign node_mag[i]   = in_mag[i];
        assign node_index[i] = INDEX_W'(i);
      end
    end else begin : g_node
      logic [  SUM_W-1:0] node_sum_d  [COUNT];
      logic [  MAG_W-1:0] node_mag_d  [COUNT];
      logic [INDEX_W-1:0] node_index_d[COUNT];

      for (genvar i = 0; i < COUNT; i++) begin : g_pair
        logic right_wins;

        assign right_wins = g_level[level-1].node_mag[2*i+1] > g_level[level-1].node_mag[2*i];
        assign node_sum_d[i] = SUM_W'(g_level[level-1].node_sum[2*i])
            + SUM_W'(g_level[level-1].node_sum[2*i+1]);
        assign node_mag_d[i] = right_wins ? g_level[level-1].node_mag[2*i+1]
            : g_level[level-1].node_mag[2*i];
        assign node_index_d[i] = right_wins ? g_level[level-1].node_index[2*i+1]
            : g_level[level-1].node_index[2*i];
      end

      // The stage of this level loads only with a dwell end in it
      if ((level % 2 == 0) || (level == LEVELS)) begin : g_reg
        logic level_enable;

        if (level == 2) begin : g_first
          assign level_enable = in_valid;
        end else begin : g_later
          assign level_enable = stage_valid_q[(level-1)/2-1];
        end

        always_ff @(posedge clk) begin
          if (level_enable) begin
            node_sum   <= node_sum_d;
            node_mag   <= node_mag_d;
            node_index <= node_index_d;
          end
        end
      end else begin : g_wire
        assign node_sum   = node_sum_d;
        assign node_mag   = node_mag_d;
        assign node_index = node_index_d;
      end
    end
  end

  assign out_sum   = DWELL_SUM_W'(g_level[LEVELS].node_sum[0]);
  assign out_mag   = g_level[LEVELS].node_mag[0];
  assign out_index = g_level[LEVELS].node_index[0];

endmodule
