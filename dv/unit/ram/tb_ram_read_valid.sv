// ============================================================================
// tb_ram_read_valid.sv
// Read-valid flag of a RAM wrapper's hold after reset
// ============================================================================

module tb_ram_read_valid #(
    parameter string NAME  = "tb_ram",
    parameter int    DEPTH = 64,
    parameter int    WIDTH = 256
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_read,
    input  logic in_read_valid,
    input  logic in_done,
    input  int   in_cycle,
    output int   out_errors
);

  // The flag must clear as the reset asserts, before any clock, and stay low
  // until the first read after the reset.
  bit read_seen;

  initial begin
    out_errors = 0;
    read_seen  = 1'b0;
    @(negedge rst_n);
    #1;
    if (in_read_valid !== 1'b0) begin
      out_errors = out_errors + 1;
      $display("%s %0dx%0d: read valid %b in reset before any clock", NAME, DEPTH, WIDTH,
               in_read_valid);
    end
  end

  always @(posedge clk) begin
    if (!in_done && !read_seen && in_read_valid !== 1'b0) begin
      out_errors <= out_errors + 1;
      $display("%s %0dx%0d: cycle %0d read valid %b before the first read", NAME, DEPTH, WIDTH,
               in_cycle, in_read_valid);
    end
    if (rst_n && in_read) begin
      read_seen = 1'b1;
    end
  end

endmodule
