module sop_scu_pe
  import sop_pkg::*;
(
    input  logic [LLR_W-1:0] i_a,
    input  logic [LLR_W-1:0] i_b,
    input  logic             i_g,
    input  logic             i_u,
    output logic [LLR_W-1:0] o_llr
);

  localparam int MAG_W = LLR_W - 1;
  localparam int SUM_W = LLR_W + 1;
  localparam logic signed [SUM_W-1:0] SUM_MAX = SUM_W'(LLR_MAX);
  localparam logic signed [SUM_W-1:0] SUM_MIN = -SUM_W'(LLR_MAX);

  logic [MAG_W-1:0] mag_a;
  logic [MAG_W-1:0] mag_b;
  logic [MAG_W-1:0] mag_min;
  logic sign_f;
  logic [LLR_W-1:0] f_llr;
  logic signed [SUM_W-1:0] a_wide;
  logic signed [SUM_W-1:0] b_wide;
  logic signed [SUM_W-1:0] sum;
  logic [LLR_W-1:0] g_llr;

  // min-sum f, inputs never reach -128 and their magnitude fits MAG_W bits
  assign mag_a = i_a[LLR_W-1] ? MAG_W'(-i_a) : i_a[MAG_W-1:0];
  assign mag_b = i_b[LLR_W-1] ? MAG_W'(-i_b) : i_b[MAG_W-1:0];
  assign mag_min = (mag_a < mag_b) ? mag_a : mag_b;
  assign sign_f = i_a[LLR_W-1] ^ i_b[LLR_W-1];
  assign f_llr = sign_f ? -{1'b0, mag_min} : {1'b0, mag_min};

  // g with saturation
  assign a_wide = SUM_W'(signed'(i_a));
  assign b_wide = SUM_W'(signed'(i_b));
  assign sum = i_u ? b_wide - a_wide : b_wide + a_wide;

  always_comb begin
    if (sum > SUM_MAX) begin
      g_llr = LLR_W'(SUM_MAX);
    end else if (sum < SUM_MIN) begin
      g_llr = LLR_W'(SUM_MIN);
    end else begin
      g_llr = LLR_W'(sum);
    end
  end

  assign o_llr = i_g ? g_llr : f_llr;

endmodule
