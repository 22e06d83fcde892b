// ============================================================================
// bmj_ram_1r1w.sv
// One-read one-write RAM wrapper over ASAP7 register files
// ============================================================================

module bmj_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    parameter bit HOLD  = 1'b1
) (
    input  logic                     clk,
    // Arrays kept in flops have no control flop to reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                     rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     in_write_enable,
    input  logic [$clog2(DEPTH)-1:0] in_write_address,
    input  logic [        WIDTH-1:0] in_write_data,
    input  logic                     in_read_enable,
    input  logic [$clog2(DEPTH)-1:0] in_read_address,
    output logic [        WIDTH-1:0] out_read_data
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int FLOP_BITS = 4096;
  localparam bit USE_MACROS = (DEPTH * WIDTH) > FLOP_BITS;
  localparam int ADDRESS_W = $clog2(DEPTH);
  localparam int MACRO_DEPTH = 64;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_ADDRESS_W = $clog2(MACRO_DEPTH);
  localparam int BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int SLICES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int PADDED_W = SLICES * MACRO_WIDTH;
  localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  if (!USE_MACROS) begin : g_flops

    // ------------------------------------------------------------------------
    // Flop array
    // ------------------------------------------------------------------------
    logic [WIDTH-1:0] memory_q[DEPTH];

    always_ff @(posedge clk) begin
      if (in_write_enable) begin
        memory_q[in_write_address] <= in_write_data;
      end
      if (in_read_enable) begin
        out_read_data <= memory_q[in_read_address];
      end
    end

  end else begin : g_macros

    // ------------------------------------------------------------------------
    // Bank decode
    // ------------------------------------------------------------------------
    logic [         BANK_W-1:0] ram_macro_write_bank;
    logic [         BANK_W-1:0] ram_macro_read_bank;
    logic [MACRO_ADDRESS_W-1:0] ram_macro_write_address;
    logic [MACRO_ADDRESS_W-1:0] ram_macro_read_address;
    logic [          BANKS-1:0] ram_macro_write_enable;
    logic [          BANKS-1:0] ram_macro_read_enable;
    logic [       PADDED_W-1:0] ram_macro_write_data;

    assign ram_macro_write_address = MACRO_ADDRESS_W'(in_write_address);
    assign ram_macro_read_address  = MACRO_ADDRESS_W'(in_read_address);
    assign ram_macro_write_data    = PADDED_W'(in_write_data);

    if (BANKS > 1) begin : g_bank_select
      assign ram_macro_write_bank = in_write_address[ADDRESS_W-1-:BANK_W];
      assign ram_macro_read_bank  = in_read_address[ADDRESS_W-1-:BANK_W];
    end else begin : g_one_bank
      assign ram_macro_write_bank = '0;
      assign ram_macro_read_bank  = '0;
    end

    always_comb begin
      for (int bank = 0; bank < BANKS; bank++) begin
        ram_macro_write_enable[bank] = in_write_enable && (ram_macro_write_bank == BANK_W'(bank));
        ram_macro_read_enable[bank]  = in_read_enable && (ram_macro_read_bank == BANK_W'(bank));
      end
    end

    // ------------------------------------------------------------------------
    // Macro array
    // ------------------------------------------------------------------------
    // Unused data bits of the last slice are written as zeros
    logic [BANKS-1:0][PADDED_W-1:0] macro_ram_read_data;

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
        fakeregfile_64x64 u_macro (
            .wclk     (clk),
            .rclk     (clk),
            .wen_in   (ram_macro_write_enable[bank]),
            .ren_in   (ram_macro_read_enable[bank]),
            .waddr_in (ram_macro_write_address),
            .raddr_in (ram_macro_read_address),
            .wdata_in (ram_macro_write_data[slice*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rdata_out(macro_ram_read_data[bank][slice*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // ------------------------------------------------------------------------
    // Output select and hold
    // ------------------------------------------------------------------------
    bmj_ram_out #(
        .BANKS   (BANKS),
        .PADDED_W(PADDED_W),
        .WIDTH   (WIDTH),
        .HOLD    (HOLD)
    ) u_out (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_read      (in_read_enable),
        .in_bank      (ram_macro_read_bank),
        .in_macro_data(macro_ram_read_data),
        .out_read_data(out_read_data)
    );

  end

endmodule
