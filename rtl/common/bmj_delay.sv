// ============================================================================
// bmj_delay.sv
// Fixed delay line for data beside a pipeline
// ============================================================================

module bmj_delay #(
    parameter int WIDTH  = 1,
    parameter int STAGES = 1
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  if (STAGES == 0) begin : g_wire
    assign out_data = in_data;
  end else begin : g_line
    logic [STAGES-1:0][WIDTH-1:0] line_data_q;

    always_ff @(posedge clk) begin
      line_data_q[0] <= in_data;
      for (int s = 1; s < STAGES; s++) begin
        line_data_q[s] <= line_data_q[s-1];
      end
    end

    assign out_data = line_data_q[STAGES-1];
  end

endmodule
