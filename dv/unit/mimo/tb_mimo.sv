// ============================================================================
// tb_mimo.sv
// Equalizer unit testbench, file-driven with a carrier return model
// ============================================================================

module tb_mimo
  import bmj_pkg::*;
  import bmj_mimo_pkg::*;
#(
    parameter int UPDATE_SYMBOLS = GRAD_SYMS
);

  localparam int CTRL_W = 64;
  localparam int WORD_W = LANES * $bits(cpx_t);
  localparam int RECORD_W = $bits(grad_ret_t) - 1;
  localparam int RET_SLOTS = 128;
  localparam int RESET_CLOCKS = 5;

  // --------------------------------------------------------------------------
  // Stimulus line
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic        first;
    logic [11:0] tag;
    logic [15:0] rde_updates;
    logic [15:0] cma_updates;
    logic [3:0]  mu_dd;
    logic [3:0]  mu_rde;
    logic [3:0]  mu_cma;
    eq_mode_e    force_mode;
    logic        force_en;
    logic        freeze;
    mod_e        modulation;
    logic        valid;
    logic        reinit;
  } stim_ctrl_t;

  logic                  clk;
  logic                  rst_n;

  ch_cfg_t               cfg;
  logic                  in_reinit;
  cpx_t      [LANES-1:0] in_x;
  cpx_t      [LANES-1:0] in_y;
  side_t                 in_side;
  cpx_t      [ SYMS-1:0] out_x;
  cpx_t      [ SYMS-1:0] out_y;
  side_t                 out_side;
  grad_ret_t             in_grad;
  eq_mode_e              out_mode;
  logic      [     15:0] out_updates;

  bmj_mimo #(
      .UPDATE_SYMBOLS(UPDATE_SYMBOLS)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .in_reinit  (in_reinit),
      .in_x       (in_x),
      .in_y       (in_y),
      .in_side    (in_side),
      .out_x      (out_x),
      .out_y      (out_y),
      .out_side   (out_side),
      .in_grad    (in_grad),
      .out_mode   (out_mode),
      .out_updates(out_updates)
  );

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  int                           stim_fd;
  int                           out_fd;
  int                           tap_fd;
  int                           errors;
  int                           cycle;
  string                        stim_name;
  string                        out_name;
  string                        tap_name;

  stim_ctrl_t                   ctrl;
  logic          [  WORD_W-1:0] word_x;
  logic          [  WORD_W-1:0] word_y;
  logic          [RECORD_W-1:0] record;
  logic          [        15:0] cma_radius;
  logic          [RECORD_W-1:0] record_queue[        $];
  logic          [  RECORD_W:0] return_slot [RET_SLOTS];
  side_t                        side_history[ LAT_MIMO];
  side_t                        side_seen;
  tap_acc_bank_t                taps_seen;

  initial begin
    if (!$value$plusargs("stim=%s", stim_name)) $fatal(1, "no +stim");
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "no +out");
    if (!$value$plusargs("taps=%s", tap_name)) $fatal(1, "no +taps");
    stim_fd = $fopen(stim_name, "r");
    out_fd  = $fopen(out_name, "w");
    tap_fd  = $fopen(tap_name, "w");
    if (stim_fd == 0 || out_fd == 0 || tap_fd == 0) $fatal(1, "cannot open files");

    errors    = 0;
    cfg       = '0;
    in_reinit = 1'b0;
    in_x      = '0;
    in_y      = '0;
    in_side   = SIDE_IDLE;
    in_grad   = '0;
    for (int s = 0; s < RET_SLOTS; s++) return_slot[s] = '0;
    for (int s = 0; s < LAT_MIMO; s++) side_history[s] = SIDE_IDLE;
    rst_n = 1'b0;
    repeat (RESET_CLOCKS) @(negedge clk);
    rst_n = 1'b1;
    taps_seen = u_dut.u_taps.taps_q;
    $fwrite(tap_fd, "0 %h\n", taps_seen);

    cycle = 0;
    while (!$feof(
        stim_fd
    )) begin
      int fields;
      fields = $fscanf(stim_fd, "%h %h %h %h %h\n", ctrl, word_x, word_y, record, cma_radius);
      if (fields != 5) break;

      // Observe cycle outputs, grad_pos against the model in the check
      side_seen = out_side;
      side_seen.grad_pos = '0;
      if (side_seen != side_history[LAT_MIMO-1]) begin
        $error("cycle %0d: out_side %h, expected %h", cycle, out_side, side_history[LAT_MIMO-1]);
        errors++;
      end
      $fwrite(out_fd, "%0d %0d %0d %0d %0d %h %h\n", cycle, out_side.valid, out_mode, out_updates,
              out_side.grad_pos, out_x, out_y);
      if (u_dut.u_taps.taps_q != taps_seen) begin
        taps_seen = u_dut.u_taps.taps_q;
        $fwrite(tap_fd, "%0d %h\n", cycle, taps_seen);
      end

      // Carrier return model: ideal decisions and known phase of each word
      // that left, back LAT_GRAD_RET clocks later
      if (out_side.valid) begin
        if (record_queue.size() == 0) begin
          $error("cycle %0d: output word with no input word", cycle);
          errors++;
          return_slot[cycle%RET_SLOTS] = '0;
        end else begin
          return_slot[cycle%RET_SLOTS] = {1'b1, record_queue.pop_front()};
        end
      end else begin
        return_slot[cycle%RET_SLOTS] = '0;
      end
      in_grad = (cycle >= LAT_GRAD_RET) ? return_slot[(cycle-LAT_GRAD_RET)%RET_SLOTS] : '0;

      // Drive cycle inputs
      cfg.mimo_freeze = ctrl.freeze;
      cfg.mimo_force_en = ctrl.force_en;
      cfg.mimo_force_mode = ctrl.force_mode;
      cfg.mimo_mu_cma = ctrl.mu_cma;
      cfg.mimo_mu_rde = ctrl.mu_rde;
      cfg.mimo_mu_dd = ctrl.mu_dd;
      cfg.mimo_cma_updates = ctrl.cma_updates;
      cfg.mimo_rde_updates = ctrl.rde_updates;
      cfg.mimo_cma_radius = cma_radius;
      cfg.modulation = ctrl.modulation;
      in_reinit = ctrl.reinit;
      in_x = word_x;
      in_y = word_y;
      in_side = SIDE_IDLE;
      in_side.valid = ctrl.valid;
      in_side.first = ctrl.first;
      in_side.modulation = ctrl.modulation;
      in_side.mu = ctrl.tag;
      in_side.fft_shift = ctrl.tag[9:0];
      if (ctrl.valid) record_queue.push_back(record);
      for (int s = LAT_MIMO - 1; s > 0; s--) side_history[s] = side_history[s-1];
      side_history[0] = in_side;

      @(negedge clk);
      cycle++;
    end

    $fclose(stim_fd);
    $fclose(out_fd);
    $fclose(tap_fd);
    $display("tb_mimo: %0d cycles, %0d testbench errors", cycle, errors);
    if (errors != 0) $fatal(1, "tb_mimo: FAILED");
    $finish;
  end

endmodule
