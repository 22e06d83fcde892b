// ============================================================================
// bmj_ram_sp.sv
// Single-port RAM wrapper over ASAP7 fakeram7 macros
// ============================================================================

module bmj_ram_sp #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 256,
    parameter bit HOLD  = 1'b1
) (
    input  logic                     clk,
    // Arrays kept in flops have no control flop to reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                     rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     in_enable,
    input  logic                     in_write,
    input  logic [$clog2(DEPTH)-1:0] in_address,
    input  logic [        WIDTH-1:0] in_write_data,
    output logic [        WIDTH-1:0] out_read_data
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  // Arrays of up to FLOP_BITS stay flops. Larger ones take the 64-row macro
  // where it holds every row and the 256-row macro otherwise.
  localparam int FLOP_BITS = 4096;
  localparam bit USE_MACROS = (DEPTH * WIDTH) > FLOP_BITS;
  localparam int ADDRESS_W = $clog2(DEPTH);
  localparam int MACRO_DEPTH = (DEPTH <= 64) ? 64 : 256;
  localparam int MACRO_WIDTH = 256;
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
      if (in_enable) begin
        if (in_write) begin
          memory_q[in_address] <= in_write_data;
        end else begin
          out_read_data <= memory_q[in_address];
        end
      end
    end

  end else begin : g_macros

    // ------------------------------------------------------------------------
    // Bank decode
    // ------------------------------------------------------------------------
    logic                       ram_macro_read;
    logic [         BANK_W-1:0] ram_macro_bank;
    logic [MACRO_ADDRESS_W-1:0] ram_macro_address;
    logic [          BANKS-1:0] ram_macro_enable;
    logic [       PADDED_W-1:0] ram_macro_write_data;

    assign ram_macro_read       = in_enable && !in_write;
    assign ram_macro_address    = MACRO_ADDRESS_W'(in_address);
    assign ram_macro_write_data = PADDED_W'(in_write_data);

    if (BANKS > 1) begin : g_bank_select
      assign ram_macro_bank = in_address[ADDRESS_W-1-:BANK_W];
    end else begin : g_one_bank
      assign ram_macro_bank = '0;
    end

    always_comb begin
      for (int bank = 0; bank < BANKS; bank++) begin
        ram_macro_enable[bank] = in_enable && (ram_macro_bank == BANK_W'(bank));
      end
    end

    // ------------------------------------------------------------------------
    // Macro array
    // ------------------------------------------------------------------------
    // Unused data bits of the last slice are written as zeros
    logic [BANKS-1:0][PADDED_W-1:0] macro_ram_read_data;

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
        if (MACRO_DEPTH == 64) begin : g_small
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (ram_macro_enable[bank]),
              .we_in  (in_write),
              .addr_in(ram_macro_address),
              .wd_in  (ram_macro_write_data[slice*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (macro_ram_read_data[bank][slice*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_large
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (ram_macro_enable[bank]),
              .we_in  (in_write),
              .addr_in(ram_macro_address),
              .wd_in  (ram_macro_write_data[slice*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (macro_ram_read_data[bank][slice*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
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
        .in_read      (ram_macro_read),
        .in_bank      (ram_macro_bank),
        .in_macro_data(macro_ram_read_data),
        .out_read_data(out_read_data)
    );

  end

endmodule
