// ============================================================================
// bmj_delay_ram.sv
// Fixed delay line for wide data held in a RAM
// ============================================================================

module bmj_delay_ram #(
    parameter int WIDTH  = 64,
    parameter int STAGES = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  // --------------------------------------------------------------------------
  // Circular buffer geometry
  // --------------------------------------------------------------------------
  // A word spends one clock in the write register, one in the RAM read and
  // one in the read register, and the rest of its delay stored in the RAM
  localparam int RAM_STAGES = 3;
  localparam int MIN_STAGES = RAM_STAGES + 1;
  localparam int LEAD = STAGES - RAM_STAGES;
  localparam int DEPTH = 2 ** $clog2(LEAD + 1);
  localparam int ADDRESS_W = $clog2(DEPTH);

  // Read pointer starts one lead behind the write pointer
  localparam logic [ADDRESS_W-1:0] READ_START = ADDRESS_W'(DEPTH - LEAD);

  if (STAGES < MIN_STAGES) begin : g_too_short
    $error("bmj_delay_ram: a RAM delay needs at least %0d stages", MIN_STAGES);
  end

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------
  // Both pointers step once a clock, so the read never meets the address
  // being written. Reads wait for the first clock out of reset, and the RAM
  // reads on every later clock, so its wrapper keeps no output hold.
  logic                 ram_read_enable_q;
  logic [ADDRESS_W-1:0] ram_write_address_q;
  logic [ADDRESS_W-1:0] ram_read_address_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_read_enable_q   <= 1'b0;
      ram_write_address_q <= '0;
      ram_read_address_q  <= READ_START;
    end else begin
      ram_read_enable_q   <= 1'b1;
      ram_write_address_q <= ram_write_address_q + 1'b1;
      ram_read_address_q  <= ram_read_address_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Write register, RAM and read register
  // --------------------------------------------------------------------------
  logic [WIDTH-1:0] ram_write_data_q;
  logic [WIDTH-1:0] ram_read_data;
  logic [WIDTH-1:0] ram_read_data_q;

  always_ff @(posedge clk) begin
    ram_write_data_q <= in_data;
  end

  bmj_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .HOLD (1'b0)
  ) u_ram (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_write_enable (1'b1),
      .in_write_address(ram_write_address_q),
      .in_write_data   (ram_write_data_q),
      .in_read_enable  (ram_read_enable_q),
      .in_read_address (ram_read_address_q),
      .out_read_data   (ram_read_data)
  );

  always_ff @(posedge clk) begin
    ram_read_data_q <= ram_read_data;
  end

  assign out_data = ram_read_data_q;

endmodule
