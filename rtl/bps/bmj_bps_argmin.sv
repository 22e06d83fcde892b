// ============================================================================
// bmj_bps_argmin.sv
// Index of the smallest window sum
// ============================================================================

// Ties go to the lower index. Two compare levels per stage. Fewer than 32
// test phases are padded with the largest sum, which never wins, so the
// latency stays three clocks.
module bmj_bps_argmin #(
    parameter int TEST_PHASES = 32,
    parameter int SUM_W       = 22
) (
    input  logic                           clk,
    input  logic [              SUM_W-1:0] in_sum   [TEST_PHASES],
    output logic [$clog2(TEST_PHASES)-1:0] out_index
);

  localparam int INDEX_W = $clog2(TEST_PHASES);
  localparam int TREE_SIZE = 32;
  localparam int TREE_INDEX_W = $clog2(TREE_SIZE);
  localparam int LEVEL1_SIZE = TREE_SIZE / 4;
  localparam int LEVEL2_SIZE = LEVEL1_SIZE / 4;

  localparam bit PHASES_OK = (TEST_PHASES >= 2) && (TEST_PHASES <= TREE_SIZE) &&
      ((TEST_PHASES & (TEST_PHASES - 1)) == 0);

  // The tree covers 32 sums, and the phase step of the search and the
  // unwrap both take the test phases as a power of two
  if (!PHASES_OK) begin : g_bad_phases
    $error("bmj_bps_argmin: TEST_PHASES must be a power of 2 from 2 to 32");
  end

  typedef struct packed {
    logic [SUM_W-1:0]        sum;
    logic [TREE_INDEX_W-1:0] index;
  } cand_t;

  function automatic cand_t better(cand_t low, cand_t high);
    return (high.sum < low.sum) ? high : low;
  endfunction

  // --------------------------------------------------------------------------
  // Compare tree
  // --------------------------------------------------------------------------
  cand_t level0[TREE_SIZE];
  cand_t level1_s1[LEVEL1_SIZE];
  cand_t level2_s2[LEVEL2_SIZE];

  always_comb begin
    for (int t = 0; t < TREE_SIZE; t++) begin
      level0[t] = '{sum: '1, index: TREE_INDEX_W'(t)};
    end
    for (int t = 0; t < TEST_PHASES; t++) begin
      level0[t].sum = in_sum[t];
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < LEVEL1_SIZE; k++) begin
      level1_s1[k] <=
          better(better(level0[4*k], level0[4*k+1]), better(level0[4*k+2], level0[4*k+3]));
    end
    for (int k = 0; k < LEVEL2_SIZE; k++) begin
      level2_s2[k] <= better(better(level1_s1[4*k], level1_s1[4*k+1]),
                             better(level1_s1[4*k+2], level1_s1[4*k+3]));
    end
    out_index <= INDEX_W'(better(level2_s2[0], level2_s2[1]).index);
  end

endmodule
