// ============================================================================
// bmj_mimo_grad_delay.sv
// Holds gradient symbols until their carrier return
// ============================================================================

module bmj_mimo_grad_delay
  import bmj_pkg::*;
  import bmj_mimo_pkg::*;
#(
    parameter int UPDATE_SYMBOLS = GRAD_SYMS
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     in_clear,
    input  grad_tag_t                                in_tag,
    input  cpx_t      [UPDATE_SYMBOLS-1:0]           in_out_x,
    input  cpx_t      [UPDATE_SYMBOLS-1:0]           in_out_y,
    input  cpx_t      [UPDATE_SYMBOLS-1:0][TAPS-1:0] in_window_x,
    input  cpx_t      [UPDATE_SYMBOLS-1:0][TAPS-1:0] in_window_y,
    output grad_tag_t                                out_tag,
    output cpx_t      [UPDATE_SYMBOLS-1:0]           out_out_x,
    output cpx_t      [UPDATE_SYMBOLS-1:0]           out_out_y,
    output cpx_t      [UPDATE_SYMBOLS-1:0][TAPS-1:0] out_window_x,
    output cpx_t      [UPDATE_SYMBOLS-1:0][TAPS-1:0] out_window_y
);

  // --------------------------------------------------------------------------
  // Circular buffer geometry
  // --------------------------------------------------------------------------
  // A word spends one clock in the write register, one in the RAM read and
  // one in the read register, and the rest of its delay stored in the RAM
  localparam int RAM_STAGES = 3;
  localparam int MIN_STAGES = RAM_STAGES + 1;

  localparam int WINDOW_W = 2 * UPDATE_SYMBOLS * TAPS * $bits(cpx_t);
  localparam int WINDOW_LEAD = WIN_STAGES - RAM_STAGES;
  localparam int WINDOW_DEPTH = 2 ** $clog2(WINDOW_LEAD + 1);
  localparam int WINDOW_ADDR_W = $clog2(WINDOW_DEPTH);

  localparam int OUT_W = 2 * UPDATE_SYMBOLS * $bits(cpx_t);
  localparam int OUT_LEAD = DELAY_TO_ERROR - RAM_STAGES;
  localparam int OUT_DEPTH = 2 ** $clog2(OUT_LEAD + 1);
  localparam int OUT_ADDR_W = $clog2(OUT_DEPTH);

  // The window RAM is split into groups of register files, each with its own
  // copy of the pointers and read enable, because one register cannot drive
  // the address pins of all the macros (120 at the full width, two banks of
  // 60) within the clock. The copies are kept, or synthesis merges them.
  localparam int MACRO_W = 64;
  localparam int GROUP_COLUMNS = 10;  // macros side by side, each bank
  localparam int GROUP_W = GROUP_COLUMNS * MACRO_W;
  localparam int WINDOW_GROUPS = (WINDOW_W + GROUP_W - 1) / GROUP_W;

  // Read pointers start one lead behind the write pointers
  localparam logic [WINDOW_ADDR_W-1:0] WINDOW_READ_START =
      WINDOW_ADDR_W'(WINDOW_DEPTH - WINDOW_LEAD);
  localparam logic [OUT_ADDR_W-1:0] OUT_READ_START = OUT_ADDR_W'(OUT_DEPTH - OUT_LEAD);

  if (WIN_STAGES < MIN_STAGES || DELAY_TO_ERROR < MIN_STAGES) begin : g_too_short
    $error("bmj_mimo_grad_delay: a RAM delay needs at least %0d stages", MIN_STAGES);
  end

  // --------------------------------------------------------------------------
  // Tags, cleared by a reinit
  // --------------------------------------------------------------------------
  grad_tag_t [DELAY_TO_ERROR-1:0] tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else if (in_clear) begin
      tag_q <= '0;
    end else begin
      tag_q[0] <= in_tag;
      for (int s = 1; s < DELAY_TO_ERROR; s++) begin
        tag_q[s] <= tag_q[s-1];
      end
    end
  end

  assign out_tag = tag_q[DELAY_TO_ERROR-1];

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------
  // Every pointer steps once a clock, so write and read stay one lead apart
  // and the read never meets the address being written. Reads wait for the
  // first clock out of reset because pointers that have not yet seen a reset
  // edge could collide. The RAMs read on every later clock, so their wrappers
  // keep no output hold.
  (* keep *)logic [WINDOW_GROUPS-1:0]                    window_read_enable_q;
  (* keep *)logic [WINDOW_GROUPS-1:0][WINDOW_ADDR_W-1:0] window_write_address_q;
  (* keep *)logic [WINDOW_GROUPS-1:0][WINDOW_ADDR_W-1:0] window_read_address_q;
  logic                                        out_read_enable_q;
  logic [   OUT_ADDR_W-1:0]                    out_write_address_q;
  logic [   OUT_ADDR_W-1:0]                    out_read_address_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_read_enable_q   <= '0;
      window_write_address_q <= '0;
      window_read_address_q  <= {WINDOW_GROUPS{WINDOW_READ_START}};
      out_read_enable_q      <= 1'b0;
      out_write_address_q    <= '0;
      out_read_address_q     <= OUT_READ_START;
    end else begin
      for (int group = 0; group < WINDOW_GROUPS; group++) begin
        window_read_enable_q[group]   <= 1'b1;
        window_write_address_q[group] <= window_write_address_q[group] + 1'b1;
        window_read_address_q[group]  <= window_read_address_q[group] + 1'b1;
      end
      out_read_enable_q   <= 1'b1;
      out_write_address_q <= out_write_address_q + 1'b1;
      out_read_address_q  <= out_read_address_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Write registers
  // --------------------------------------------------------------------------
  logic [WINDOW_W-1:0] window_write_data_q;
  logic [   OUT_W-1:0] out_write_data_q;

  always_ff @(posedge clk) begin
    window_write_data_q <= {in_window_y, in_window_x};
    out_write_data_q    <= {in_out_y, in_out_x};
  end

  // --------------------------------------------------------------------------
  // Input windows
  // --------------------------------------------------------------------------
  logic [WINDOW_W-1:0] window_read_data;
  logic [WINDOW_W-1:0] window_read_data_q;

  for (genvar group = 0; group < WINDOW_GROUPS; group++) begin : g_window_group
    localparam int LOW = group * GROUP_W;
    localparam int WIDTH = (WINDOW_W - LOW < GROUP_W) ? WINDOW_W - LOW : GROUP_W;

    bmj_ram_1r1w #(
        .DEPTH(WINDOW_DEPTH),
        .WIDTH(WIDTH),
        .HOLD (1'b0)
    ) u_window_ram (
        .clk             (clk),
        .rst_n           (rst_n),
        .in_write_enable (1'b1),
        .in_write_address(window_write_address_q[group]),
        .in_write_data   (window_write_data_q[LOW+:WIDTH]),
        .in_read_enable  (window_read_enable_q[group]),
        .in_read_address (window_read_address_q[group]),
        .out_read_data   (window_read_data[LOW+:WIDTH])
    );
  end

  always_ff @(posedge clk) begin
    window_read_data_q <= window_read_data;
  end

  assign {out_window_y, out_window_x} = window_read_data_q;

  // --------------------------------------------------------------------------
  // Outputs of the gradient symbols
  // --------------------------------------------------------------------------
  logic [OUT_W-1:0] out_read_data;
  logic [OUT_W-1:0] out_read_data_q;

  bmj_ram_1r1w #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(OUT_W),
      .HOLD (1'b0)
  ) u_out_ram (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_write_enable (1'b1),
      .in_write_address(out_write_address_q),
      .in_write_data   (out_write_data_q),
      .in_read_enable  (out_read_enable_q),
      .in_read_address (out_read_address_q),
      .out_read_data   (out_read_data)
  );

  always_ff @(posedge clk) begin
    out_read_data_q <= out_read_data;
  end

  assign {out_out_y, out_out_x} = out_read_data_q;

endmodule
