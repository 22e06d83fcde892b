// ============================================================================
// tb_carrier_fec_ports.svh
// FEC output framer ports shared by its testbenches
// ============================================================================

logic                                  clk;
logic                                  rst_n;
ch_cfg_t                               cfg;
cpx_t        [     SYMS-1:0]           in_x;
cpx_t        [     SYMS-1:0]           in_y;
side_t                                 in_side;
soft_t       [     SYMS-1:0]           out_x;
soft_t       [     SYMS-1:0]           out_y;
logic                                  out_frame_valid;
logic        [SAT_CNT_W-1:0]           out_sats;
pilot_info_t [          1:0]           in_pilot_info;
logic        [          1:0][SYMS-1:0] out_pilot;
logic        [          1:0][SYMS-1:0] out_pilot_start;
pilot_info_t [          1:0]           out_pilot_info;

bmj_fec_framer u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg              (cfg),
    .in_x             (in_x),
    .in_y             (in_y),
    .in_side          (in_side),
    .in_pilot_info    (in_pilot_info),
    .out_x            (out_x),
    .out_y            (out_y),
    .out_frame_valid  (out_frame_valid),
    .out_sats         (out_sats),
    .out_pilot_x      (out_pilot[0]),
    .out_pilot_y      (out_pilot[1]),
    .out_pilot_start_x(out_pilot_start[0]),
    .out_pilot_start_y(out_pilot_start[1]),
    .out_pilot_info   (out_pilot_info)
);
