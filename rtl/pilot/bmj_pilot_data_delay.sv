// ============================================================================
// bmj_pilot_data_delay.sv
// Pilot data and phase delay in register files
// ============================================================================

module bmj_pilot_data_delay #(
    parameter int WIDTH  = 64,
    parameter int STAGES = 18
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  // --------------------------------------------------------------------------
  // Circular buffer geometry
  // --------------------------------------------------------------------------
  // in_data must come from a register, because it is written to the RAM
  // without one. A word then spends one clock in the RAM read and one in the
  // read register, and the rest of its delay stored in the RAM.
  localparam int RAM_STAGES = 2;
  localparam int MIN_STAGES = RAM_STAGES + 1;
  localparam int LEAD = STAGES - RAM_STAGES;
  localparam int DEPTH = 2 ** $clog2(LEAD + 1);
  localparam int ADDRESS_W = $clog2(DEPTH);

  // One pointer register cannot drive the address pins of every macro
  // within the clock, so each group of register files has its own kept copy
  // of the pointers and read enable.
  localparam int MACRO_W = 64;
  localparam int GROUP_COLUMNS = 10;
  localparam int GROUP_W = GROUP_COLUMNS * MACRO_W;
  localparam int GROUPS = (WIDTH + GROUP_W - 1) / GROUP_W;

  localparam logic [ADDRESS_W-1:0] READ_START = ADDRESS_W'(DEPTH - LEAD);

  if (STAGES < MIN_STAGES) begin : g_too_short
    $error("bmj_pilot_data_delay: a RAM delay needs at least %0d stages", MIN_STAGES);
  end

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------
  // Both pointers step every clock, so the read stays one lead behind the
  // write and never meets the row being written. Reads start on the first
  // clock out of reset.
  (* keep *)logic [GROUPS-1:0]                read_enable_q;
  (* keep *)logic [GROUPS-1:0][ADDRESS_W-1:0] write_address_q;
  (* keep *)logic [GROUPS-1:0][ADDRESS_W-1:0] read_address_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_enable_q   <= '0;
      write_address_q <= '0;
      read_address_q  <= {GROUPS{READ_START}};
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        read_enable_q[group]   <= 1'b1;
        write_address_q[group] <= write_address_q[group] + 1'b1;
        read_address_q[group]  <= read_address_q[group] + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Register files
  // --------------------------------------------------------------------------
  logic [WIDTH-1:0] read_data;
  logic [WIDTH-1:0] read_data_q;

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    localparam int LOW = group * GROUP_W;
    localparam int GROUP_WIDTH = (WIDTH - LOW < GROUP_W) ? WIDTH - LOW : GROUP_W;

    bmj_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(GROUP_WIDTH),
        .HOLD (1'b0)
    ) u_ram (
        .clk             (clk),
        .rst_n           (rst_n),
        .in_write_enable (1'b1),
        .in_write_address(write_address_q[group]),
        .in_write_data   (in_data[LOW+:GROUP_WIDTH]),
        .in_read_enable  (read_enable_q[group]),
        .in_read_address (read_address_q[group]),
        .out_read_data   (read_data[LOW+:GROUP_WIDTH])
    );
  end

  // --------------------------------------------------------------------------
  // Read register
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    read_data_q <= read_data;
  end

  assign out_data = read_data_q;

endmodule
