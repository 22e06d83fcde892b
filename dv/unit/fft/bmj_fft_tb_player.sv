// ============================================================================
// bmj_fft_tb_player.sv
// Drives FFT input words from a vector file
// ============================================================================

// One line per clock: valid, first, shift, inverse shift, then one word per
// lane as {re, im}. Inputs change on the falling edge.
module bmj_fft_tb_player #(
    parameter int LANES = 256
) (
    input     logic                                   clk,
    input     logic                                   start,
    input var string                                  path,
    output    logic                                   out_valid,
    output    logic                                   out_first,
    output    logic          [bmj_pkg::LOG2N_MAX-1:0] out_shift,
    output    logic          [bmj_pkg::LOG2N_MAX-1:0] out_ishift,
    output    bmj_pkg::cpx_t [             LANES-1:0] out_data,
    output    logic                                   done,
    output    int                                     errors
);

  int          file;
  int          count;
  logic [31:0] field;
  logic [31:0] value;

  initial begin
    out_valid  = 1'b0;
    out_first  = 1'b0;
    out_shift  = '0;
    out_ishift = '0;
    out_data   = '0;
    done       = 1'b0;
    errors     = 0;
    file       = 0;
  end

  always @(negedge clk) begin
    if (start && !done) begin
      if (file == 0) begin
        file = $fopen(path, "r");
        if (file == 0) begin
          $error("cannot open %s", path);
          errors++;
          done = 1'b1;
        end
      end
      if (file != 0) begin
        count = $fscanf(file, "%h", field);
        if (count != 1) begin
          out_valid = 1'b0;
          out_first = 1'b0;
          out_data  = '0;
          done      = 1'b1;
          $fclose(file);
          file = 0;
        end else begin
          out_valid  = field[0];
          count      = $fscanf(file, "%h", field);
          out_first  = field[0];
          count      = $fscanf(file, "%h", field);
          out_shift  = field[bmj_pkg::LOG2N_MAX-1:0];
          count      = $fscanf(file, "%h", field);
          out_ishift = field[bmj_pkg::LOG2N_MAX-1:0];
          for (int lane = 0; lane < LANES; lane++) begin
            count = $fscanf(file, "%h", value);
            if (count != 1) begin
              $error("short line in %s", path);
              errors++;
            end
            out_data[lane] = value;
          end
        end
      end
    end
  end

endmodule
