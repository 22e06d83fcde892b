// ============================================================================
// bmj_bps_window.sv
// Sliding window sums of every test phase
// ============================================================================

// The test phases have no paths between them. Each one is a module of its
// own with registered outputs, so synthesis can time one phase alone and
// the rest of the search with the phases as black boxes.
module bmj_bps_window
  import bmj_pkg::*;
#(
    parameter int SYMBOLS     = SYMS,
    parameter int TEST_PHASES = 32,
    parameter int DIST_W      = 17,
    parameter int SUM_W       = 22
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [       3:0] cfg_half_window,
    input  logic [DIST_W-1:0] in_dist        [SYMBOLS][TEST_PHASES],
    // One clock behind the distances
    input  logic              in_valid,
    output logic [ SUM_W-1:0] out_sum        [SYMBOLS][TEST_PHASES]
);

  for (genvar t = 0; t < TEST_PHASES; t++) begin : g_phase
    logic [DIST_W-1:0] phase_dist[SYMBOLS];
    logic [ SUM_W-1:0] phase_sum [SYMBOLS];

    for (genvar i = 0; i < SYMBOLS; i++) begin : g_symbol
      assign phase_dist[i] = in_dist[i][t];
      assign out_sum[i][t] = phase_sum[i];
    end

    bmj_bps_window_phase #(
        .SYMBOLS(SYMBOLS),
        .DIST_W (DIST_W),
        .SUM_W  (SUM_W)
    ) u_phase (
        .clk            (clk),
        .rst_n          (rst_n),
        .cfg_half_window(cfg_half_window),
        .in_dist        (phase_dist),
        .in_valid       (in_valid),
        .out_sum        (phase_sum)
    );
  end

endmodule
