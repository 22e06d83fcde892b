// ============================================================================
// bmj_tb_top_chk.sv
// Port handshake assertions of the top
// ============================================================================

module bmj_tb_top_chk #(
    parameter int NUM_CHANNELS = 2,
    parameter int LATENCY      = 150,
    parameter int FEC_BITS     = 1024
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [NUM_CHANNELS-1:0]               ch_rst_n,
    input logic [NUM_CHANNELS-1:0][         3:0] adc_valid,
    input logic [NUM_CHANNELS-1:0]               fec_frame_valid,
    input logic [NUM_CHANNELS-1:0][FEC_BITS-1:0] fec_x,
    input logic [NUM_CHANNELS-1:0][FEC_BITS-1:0] fec_y,
    input logic [NUM_CHANNELS-1:0][        15:0] synth_word,
    input logic                                  psel,
    input logic                                  penable,
    input logic                                  pwrite,
    input logic [            11:0]               paddr,
    input logic [            31:0]               pwdata,
    input logic [             3:0]               pstrb,
    input logic [            31:0]               prdata,
    input logic                                  pready,
    input logic                                  pslverr,
    input logic                                  irq
);
  timeunit 1ps; timeprecision 1ps;

  // --------------------------------------------------------------------------
  // Reset synchronizers as the specification times them
  // --------------------------------------------------------------------------
  logic                    global_sync1;
  logic                    global_sync2;
  logic [NUM_CHANNELS-1:0] pin_sync1;
  logic [NUM_CHANNELS-1:0] pin_sync2;
  logic [NUM_CHANNELS-1:0] channel_ok;
  logic [NUM_CHANNELS-1:0] soft_reset;
  logic                    apb_done;
  logic [             1:0] edges_seen;
  logic                    armed;
  logic [NUM_CHANNELS-1:0] accepted_word;

  assign apb_done = psel && penable && pready;

  // Derived asynchronous resets act at the first edge in simulation, so the
  // reset-state checks start with the third edge
  initial edges_seen = 2'd0;
  always @(posedge clk) if (edges_seen != 2'd3) edges_seen <= edges_seen + 2'd1;
  assign armed = edges_seen == 2'd3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_sync1 <= 1'b0;
      global_sync2 <= 1'b0;
    end else begin
      global_sync1 <= 1'b1;
      global_sync2 <= global_sync1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_sync1  <= '0;
      pin_sync2  <= '0;
      channel_ok <= '0;
      soft_reset <= '0;
    end else if (global_sync2) begin
      pin_sync1  <= ch_rst_n;
      pin_sync2  <= pin_sync1;
      channel_ok <= pin_sync2 & ~soft_reset;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (apb_done && pwrite && !pslverr && paddr == 12'(256 * (c + 1)) && pstrb[0])
          soft_reset[c] <= pwdata[0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // APB4 at the ports
  // --------------------------------------------------------------------------
  setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  stable_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  error_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready);

  not_ready_in_reset :
  assert property (@(posedge clk) disable iff (!armed) !global_sync2 |-> !pready);

  read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) apb_done && !pwrite |-> !$isunknown(
      prdata
  ) && !$isunknown(
      pslverr
  ));

  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      pready
  ) && !$isunknown(
      fec_frame_valid
  ) && !$isunknown(
      synth_word
  ) && !$isunknown(
      irq
  ));

  // --------------------------------------------------------------------------
  // Channels
  // --------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    logic               accepted;
    logic [LATENCY-1:0] accepted_delay;

    assign accepted = (&adc_valid[c]) && channel_ok[c] && global_sync2;
    assign accepted_word[c] = accepted;

    always_ff @(posedge clk) accepted_delay <= {accepted_delay[LATENCY-2:0], accepted};

    valid_symbols_known :
    assert property (@(posedge clk) disable iff (!rst_n) fec_frame_valid[c] |-> !$isunknown(
        fec_x[c]
    ) && !$isunknown(
        fec_y[c]
    ));

    valid_from_accepted :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
      fec_frame_valid[c] |-> accepted_delay[LATENCY-1]);

    no_valid_in_reset :
    assert property (@(posedge clk) disable iff (!armed)
      !(channel_ok[c] && global_sync2) |-> !fec_frame_valid[c]);

    synth_mid_in_reset :
    assert property (@(posedge clk) disable iff (!armed)
      !(channel_ok[c] && global_sync2) |-> synth_word[c] == 16'h8000);
  end

  // --------------------------------------------------------------------------
  // Cover points per channel
  // --------------------------------------------------------------------------
  // Written out per channel because the coverage data merge the instances of
  // one line in a generate loop into a single count
  if (NUM_CHANNELS > 0) begin : g_cover_0
    accepted_word_cover :
    cover property (@(posedge clk) accepted_word[0] ##LATENCY fec_frame_valid[0]);
  end

  if (NUM_CHANNELS > 1) begin : g_cover_1
    accepted_word_cover :
    cover property (@(posedge clk) accepted_word[1] ##LATENCY fec_frame_valid[1]);
  end

  if (NUM_CHANNELS > 2) begin : g_cover_2
    accepted_word_cover :
    cover property (@(posedge clk) accepted_word[2] ##LATENCY fec_frame_valid[2]);
  end

  if (NUM_CHANNELS > 3) begin : g_cover_3
    accepted_word_cover :
    cover property (@(posedge clk) accepted_word[3] ##LATENCY fec_frame_valid[3]);
  end

endmodule

bind bmj_cde_top bmj_tb_top_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .LATENCY     (LATENCY),
    .FEC_BITS    ($bits(fec_x) / NUM_CHANNELS)
) u_tb_top_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ch_rst_n       (ch_rst_n),
    .adc_valid      (adc_valid),
    .fec_frame_valid(fec_frame_valid),
    .fec_x          (fec_x),
    .fec_y          (fec_y),
    .synth_word     (synth_word),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata),
    .pstrb          (pstrb),
    .prdata         (prdata),
    .pready         (pready),
    .pslverr        (pslverr),
    .irq            (irq)
);
