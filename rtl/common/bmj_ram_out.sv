// ============================================================================
// bmj_ram_out.sv
// Read bank select and hold of the RAM wrappers
// ============================================================================

module bmj_ram_out #(
    parameter  int BANKS    = 1,
    parameter  int PADDED_W = 256,
    parameter  int WIDTH    = 256,
    parameter  bit HOLD     = 1'b1,
    localparam int BANK_W   = (BANKS > 1) ? $clog2(BANKS) : 1
) (
    // One bank without a hold is a plain connection, and the padding of the
    // last slice is never read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_read,
    input  logic [BANK_W-1:0]               in_bank,
    input  logic [ BANKS-1:0][PADDED_W-1:0] in_macro_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ WIDTH-1:0]               out_read_data
);

  // --------------------------------------------------------------------------
  // Bank select
  // --------------------------------------------------------------------------
  logic [WIDTH-1:0] read_data_s1;

  if (BANKS > 1) begin : g_bank_output
    logic [BANK_W-1:0] read_bank_s1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_bank_s1 <= '0;
      end else if (in_read) begin
        read_bank_s1 <= in_bank;
      end
    end

    assign read_data_s1 = in_macro_data[read_bank_s1][WIDTH-1:0];
  end else begin : g_one_output
    assign read_data_s1 = in_macro_data[0][WIDTH-1:0];
  end

  // --------------------------------------------------------------------------
  // Hold
  // --------------------------------------------------------------------------
  // The macros give no defined data after a write or an idle clock, so the
  // last read word is kept here and shown until the next read. A user that
  // reads every clock and ignores the word after an idle clock turns it off.
  if (HOLD) begin : g_hold
    logic             read_valid_s1;
    logic [WIDTH-1:0] read_hold_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_valid_s1 <= 1'b0;
      end else begin
        read_valid_s1 <= in_read;
      end
    end

    always_ff @(posedge clk) begin
      if (read_valid_s1) begin
        read_hold_q <= read_data_s1;
      end
    end

    assign out_read_data = read_valid_s1 ? read_data_s1 : read_hold_q;
  end else begin : g_no_hold
    assign out_read_data = read_data_s1;
  end

endmodule
