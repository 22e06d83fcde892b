// ============================================================================
// bmj_delay_ctl.sv
// Fixed delay line for control, reset to zero
// ============================================================================

module bmj_delay_ctl #(
    parameter int WIDTH  = 1,
    parameter int STAGES = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  if (STAGES == 0) begin : g_wire
    assign out_data = in_data;
  end else begin : g_line
    logic [STAGES-1:0][WIDTH-1:0] line_data_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_data_q <= '0;
      end else begin
        line_data_q[0] <= in_data;
        for (int s = 1; s < STAGES; s++) begin
          line_data_q[s] <= line_data_q[s-1];
        end
      end
    end

    assign out_data = line_data_q[STAGES-1];
  end

endmodule
