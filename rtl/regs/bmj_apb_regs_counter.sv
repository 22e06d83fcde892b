// ============================================================================
// bmj_apb_regs_counter.sv
// Saturating statistics counter with snapshot
// ============================================================================

module bmj_apb_regs_counter #(
    parameter int INC_W = 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_channel_reset,
    input  logic [         INC_W-1:0] in_increment,
    input  logic                      in_snapshot,
    input  logic                      in_clear,
    output logic [bmj_pkg::CNT_W-1:0] out_snapshot
);

  localparam int CNT_W = bmj_pkg::CNT_W;

  logic [CNT_W-1:0] count_count_q;
  logic [CNT_W-1:0] count_snapshot_q;
  logic [  CNT_W:0] count_sum;
  logic [CNT_W-1:0] count_held;
  logic [CNT_W-1:0] count_next;
  logic             count_enable;

  // ----------------------------------------------------------------------------
  // Count
  // ----------------------------------------------------------------------------
  // A clear in the clock of an event restarts from that event, so no event is
  // lost. The clear picks the increment after the adder, because the write
  // decode behind it arrives too late for the carry chain.
  assign count_sum    = {1'b0, count_count_q} + (CNT_W + 1)'(in_increment);
  assign count_held   = count_sum[CNT_W] ? '1 : count_sum[CNT_W-1:0];
  assign count_next   = in_clear ? CNT_W'(in_increment) : count_held;
  assign count_enable = in_clear || (in_increment != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_count_q <= '0;
    end else if (in_channel_reset) begin
      count_count_q <= '0;
    end else if (count_enable) begin
      count_count_q <= count_next;
    end
  end

  // ----------------------------------------------------------------------------
  // Snapshot
  // ----------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_snapshot_q <= '0;
    end else if (in_channel_reset) begin
      count_snapshot_q <= '0;
    end else if (in_snapshot) begin
      count_snapshot_q <= count_count_q;
    end
  end

  assign out_snapshot = count_snapshot_q;

endmodule
