// ============================================================================
// bmj_pilot_data_delay_chk.sv
// Assertions of the pilot data delay
// ============================================================================

module bmj_pilot_data_delay_chk #(
    parameter int WIDTH     = 64,
    parameter int STAGES    = 18,
    parameter int GROUPS    = 1,
    parameter int ADDRESS_W = 5,
    parameter int LEAD      = 16
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [ WIDTH-1:0]                in_data,
    input logic [ WIDTH-1:0]                out_data,
    input logic [GROUPS-1:0]                read_enable_q,
    input logic [GROUPS-1:0][ADDRESS_W-1:0] write_address_q,
    input logic [GROUPS-1:0][ADDRESS_W-1:0] read_address_q
);

  // Cleared by the same reset as the unit, so the delay is checked only for
  // words that entered after the reset ended
  int unsigned                         chk_cycles_q;
  logic        [STAGES-1:0][WIDTH-1:0] chk_data_line_q;
  logic                                chk_live;
  logic                                chk_word_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_cycles_q <= 0;
    end else if (chk_cycles_q < STAGES) begin
      chk_cycles_q <= chk_cycles_q + 1;
    end
  end

  always_ff @(posedge clk) begin
    chk_data_line_q <= {chk_data_line_q[STAGES-2:0], in_data};
  end

  assign chk_live = (chk_cycles_q >= STAGES);

  // Words still unknown from power-up are left out
  assign chk_word_known = !$isunknown(chk_data_line_q[STAGES-1]);

  // --------------------------------------------------------------------------
  // Exact delay
  // --------------------------------------------------------------------------
  exact_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
    (chk_live && chk_word_known) |-> (out_data == chk_data_line_q[STAGES-1]))
  else $error("pilot data delay output is not its input of STAGES clocks before");

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    read_lead :
    assert property (@(posedge clk) disable iff (!rst_n)
      ADDRESS_W'(write_address_q[group] - read_address_q[group]) == ADDRESS_W'(LEAD))
    else $error("pilot data delay group %0d read pointer not %0d rows behind", group, LEAD);

    copies_agree :
    assert property (@(posedge clk) disable iff (!rst_n)
      (write_address_q[group] == write_address_q[0]) && (read_enable_q[group] == read_enable_q[0]))
    else $error("pilot data delay group %0d pointer copy differs from group 0", group);

    read_after_first_clock :
    assert property (@(posedge clk) disable iff (!rst_n)
      (chk_cycles_q != 0) |-> read_enable_q[group])
    else $error("pilot data delay group %0d not reading out of reset", group);
  end

endmodule

bind bmj_pilot_data_delay bmj_pilot_data_delay_chk #(
    .WIDTH    (WIDTH),
    .STAGES   (STAGES),
    .GROUPS   (GROUPS),
    .ADDRESS_W(ADDRESS_W),
    .LEAD     (LEAD)
) u_pilot_data_delay_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_data        (in_data),
    .out_data       (out_data),
    .read_enable_q  (read_enable_q),
    .write_address_q(write_address_q),
    .read_address_q (read_address_q)
);
