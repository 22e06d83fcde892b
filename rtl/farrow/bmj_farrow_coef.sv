// ============================================================================
// bmj_farrow_coef.sv
// Delay select, clamp and powers of mu
// ============================================================================

module bmj_farrow_coef
  import bmj_pkg::*;
#(
    parameter int POW_W = 17
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    cfg_force_en,
    input  logic signed [ MU_W-1:0] cfg_force_mu,
    input  logic signed [ MU_W-1:0] in_mu,
    output logic                    out_clamp_s0,
    output logic signed [POW_W-1:0] out_mu1_s3,
    output logic signed [POW_W-1:0] out_mu2_s3,
    output logic signed [POW_W-1:0] out_mu3_s3
);

  localparam int POW_FRAC = 16;
  localparam int SQ_W = 2 * MU_W;
  localparam int CUBE_W = 3 * MU_W;
  localparam logic signed [MU_W-1:0] LIMIT = MU_W'(MU_LIMIT);

  // --------------------------------------------------------------------------
  // Select and clamp to half a sample
  // --------------------------------------------------------------------------
  logic signed [MU_W-1:0] mu_select;
  logic signed [MU_W-1:0] mu_s0;

  assign mu_select = cfg_force_en ? cfg_force_mu : in_mu;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mu_s0        <= '0;
      out_clamp_s0 <= 1'b0;
    end else begin
      out_clamp_s0 <= (mu_select > LIMIT) || (mu_select < -LIMIT);
      if (mu_select > LIMIT) begin
        mu_s0 <= LIMIT;
      end else if (mu_select < -LIMIT) begin
        mu_s0 <= -LIMIT;
      end else begin
        mu_s0 <= mu_select;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Powers, all with 16 fraction bits
  // --------------------------------------------------------------------------
  logic signed [  SQ_W-1:0] square_s1;
  logic signed [  MU_W-1:0] mu_s1;
  logic signed [CUBE_W-1:0] cube_s2;
  logic signed [ POW_W-1:0] mu2_s2;
  logic signed [  MU_W-1:0] mu_s2;

  always_ff @(posedge clk) begin
    square_s1 <= mu_s0 * mu_s0;
    mu_s1     <= mu_s0;
  end

  always_ff @(posedge clk) begin
    cube_s2 <= square_s1 * CUBE_W'(mu_s1);
    mu2_s2  <= POW_W'((square_s1 + SQ_W'(1 << (2 * MU_FRAC - POW_FRAC - 1)))
                      >>> (2 * MU_FRAC - POW_FRAC));
    mu_s2 <= mu_s1;
  end

  always_ff @(posedge clk) begin
    out_mu1_s3 <= POW_W'(mu_s2) <<< (POW_FRAC - MU_FRAC);
    out_mu2_s3 <= mu2_s2;
    out_mu3_s3 <= POW_W'((cube_s2 + CUBE_W'(1 << (3 * MU_FRAC - POW_FRAC - 1)))
                         >>> (3 * MU_FRAC - POW_FRAC));
  end

endmodule
