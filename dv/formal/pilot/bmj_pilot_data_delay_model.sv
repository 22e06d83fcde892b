// ============================================================================
// bmj_pilot_data_delay_model.sv
// Flop stand-in for the pilot data delay
// ============================================================================

// Read in place of the unit's register-file delay, with the same name and
// ports. Its output equals what the data delay proof shows of the unit: the
// input of exactly STAGES clocks earlier once STAGES clocks have passed since
// the last reset, and a free value before that.
module bmj_pilot_data_delay #(
    parameter int WIDTH  = 64,
    parameter int STAGES = 18
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  localparam int COUNT_W = $clog2(STAGES + 1);

  logic [COUNT_W-1:0]            model_count_q;
  logic [ STAGES-1:0][WIDTH-1:0] model_data_q;

  // Left undriven, so the formal flow makes it a free value in every clock
  (* anyseq *)logic [  WIDTH-1:0]            model_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q <= '0;
    end else if (model_count_q < COUNT_W'(STAGES)) begin
      model_count_q <= model_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    model_data_q <= {model_data_q[STAGES-2:0], in_data};
  end

  assign out_data = (model_count_q == COUNT_W'(STAGES)) ? model_data_q[STAGES-1] : model_free;

endmodule
