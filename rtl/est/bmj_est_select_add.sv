// ============================================================================
// bmj_est_select_add.sv
// Carry-select adder of two words
// ============================================================================

module bmj_est_select_add #(
    parameter int WIDTH = 32,
    parameter int LOW_W = WIDTH / 2
) (
    input  logic [WIDTH-1:0] in_a,
    input  logic [WIDTH-1:0] in_b,
    output logic [WIDTH-1:0] out_sum
);

  localparam int HIGH_W = WIDTH - LOW_W;

  logic [LOW_W:0] low_sum;
  logic [HIGH_W-1:0] high_sum;
  logic [HIGH_W-1:0] high_sum_carry;

  // Both upper sums are built beside the lower one, so that synthesis cannot
  // chain the whole width as one ripple adder
  assign low_sum        = {1'b0, in_a[LOW_W-1:0]} + {1'b0, in_b[LOW_W-1:0]};
  assign high_sum       = in_a[WIDTH-1:LOW_W] + in_b[WIDTH-1:LOW_W];
  assign high_sum_carry = in_a[WIDTH-1:LOW_W] + in_b[WIDTH-1:LOW_W] + HIGH_W'(1);

  assign out_sum        = {low_sum[LOW_W] ? high_sum_carry : high_sum, low_sum[LOW_W-1:0]};

endmodule
