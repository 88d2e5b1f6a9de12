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
  localparam int SUM_W = LLR_W;
  localparam logic [MAG_W-1:0] MAG_MAX = MAG_W'(LLR_MAX);

  logic sign_a;
  logic sign_b;
  logic [MAG_W-1:0] mag_a;
  logic [MAG_W-1:0] mag_b;
  logic a_smaller;
  logic [MAG_W-1:0] mag_large;
  logic [MAG_W-1:0] mag_small;
  logic same_sign;
  logic [SUM_W-1:0] mag_sum;
  logic [MAG_W-1:0] g_mag;
  logic g_sign;

  // operands are sign-magnitude, and the sign of a is flipped for g with u = 1
  assign sign_a = i_a[LLR_W-1] ^ (i_g && i_u);
  assign sign_b = i_b[LLR_W-1];
  assign mag_a = i_a[MAG_W-1:0];
  assign mag_b = i_b[MAG_W-1:0];

  assign a_smaller = mag_a < mag_b;
  assign mag_large = a_smaller ? mag_b : mag_a;
  assign mag_small = a_smaller ? mag_a : mag_b;

  // g adds magnitudes of equal signs and subtracts the smaller one otherwise
  assign same_sign = sign_a == sign_b;
  assign mag_sum = same_sign ? {1'b0, mag_large} + {1'b0, mag_small}
                             : {1'b0, mag_large} - {1'b0, mag_small};
  assign g_mag = mag_sum[SUM_W-1] ? MAG_MAX : mag_sum[MAG_W-1:0];
  assign g_sign = a_smaller ? sign_b : sign_a;

  assign o_llr = i_g ? {g_sign, g_mag} : {sign_a ^ sign_b, mag_small};

endmodule
