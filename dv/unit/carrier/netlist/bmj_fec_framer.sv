// ============================================================================
// bmj_fec_framer.sv
// FEC output framer shell around its synthesized netlist
// ============================================================================

// The netlist module is renamed bmj_fec_framer_gates when it is read, so this
// shell takes the place of the RTL in the testbenches and the bound checker.

module bmj_fec_framer
  import bmj_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  ch_cfg_t                 cfg,
    input  cpx_t    [     SYMS-1:0] in_x,
    input  cpx_t    [     SYMS-1:0] in_y,
    input  side_t                   in_side,
    output soft_t   [     SYMS-1:0] out_x,
    output soft_t   [     SYMS-1:0] out_y,
    output logic                    out_frame_valid,
    output logic    [SAT_CNT_W-1:0] out_sats
);

  bmj_fec_framer_gates u_gates (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .in_x           (in_x),
      .in_y           (in_y),
      .in_side        (in_side),
      .out_x          (out_x),
      .out_y          (out_y),
      .out_frame_valid(out_frame_valid),
      .out_sats       (out_sats)
  );

endmodule
