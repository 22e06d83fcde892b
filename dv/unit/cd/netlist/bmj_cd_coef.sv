// ============================================================================
// bmj_cd_coef.sv
// Coefficient generator shell around its synthesized netlist
// ============================================================================

// The netlist module is renamed bmj_cd_coef_gates when it is read, so this
// shell takes the place of the RTL in the testbenches. Its parameters must
// match the build of the netlist.

module bmj_cd_coef
  import bmj_pkg::*;
  import bmj_cd_pkg::*;
#(
    parameter int POINTS   = 1024,
    parameter int DISP_MAX = 50000
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_apply,
    input  logic signed [   DISP_W-1:0] in_disp,
    input  logic        [CD_EDGE_W-1:0] in_edge,
    output bank_wr_t                    out_bank,
    output logic                        out_ready,
    input  logic                        in_taken,
    output logic                        out_busy
);

  bmj_cd_coef_gates u_gates (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_apply (in_apply),
      .in_disp  (in_disp),
      .in_edge  (in_edge),
      .out_bank (out_bank),
      .out_ready(out_ready),
      .in_taken (in_taken),
      .out_busy (out_busy)
  );

endmodule
