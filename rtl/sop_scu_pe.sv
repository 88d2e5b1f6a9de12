module sop_scu_pe
  import sop_pkg::*;
(
    input  logic [LANES-1:0][LLR_W-1:0] i_a,
    input  logic [LANES-1:0][LLR_W-1:0] i_b,
    input  logic                        i_g,
    input  logic [LANES-1:0]            i_u,
    output logic [LANES-1:0][LLR_W-1:0] o_llr
);

  localparam int MAG_W = LLR_W - 1;

  for (genvar k = 0; k < LANES; k++) begin : g_lane
    logic sign_a;
    logic sign_b;
    logic [MAG_W-1:0] mag_a;
    logic [MAG_W-1:0] mag_b;
    logic [MAG_W:0] borrow;
    logic a_smaller;
    logic [MAG_W-1:0] mag_large;
    logic [MAG_W-1:0] mag_small;
    logic same_sign;
    logic [MAG_W-1:0] addend;
    logic [MAG_W:0] carry;
    logic [MAG_W-1:0] mag_sum;
    logic overflow;
    logic [MAG_W-1:0] g_mag;
    logic g_sign;

    // operands are sign-magnitude, and the sign of a is flipped for g with u = 1
    assign sign_a = i_a[k][LLR_W-1] ^ (i_g && i_u[k]);
    assign sign_b = i_b[k][LLR_W-1];
    assign mag_a = i_a[k][MAG_W-1:0];
    assign mag_b = i_b[k][MAG_W-1:0];

    // The compare and the add are written as ripple chains. The flow maps every + and < to a
    // prefix tree, which is several times larger, and this path has the slack for a ripple.
    assign borrow[0] = 1'b0;
    for (genvar i = 0; i < MAG_W; i++) begin : g_borrow
      assign borrow[i+1] = (!mag_a[i] && mag_b[i]) || (!mag_a[i] && borrow[i]) ||
          (mag_b[i] && borrow[i]);
    end

    assign a_smaller = borrow[MAG_W];
    assign mag_large = a_smaller ? mag_b : mag_a;
    assign mag_small = a_smaller ? mag_a : mag_b;

    // g adds magnitudes of equal signs and subtracts the smaller one otherwise
    assign same_sign = sign_a == sign_b;
    assign addend = same_sign ? mag_small : ~mag_small;
    assign carry[0] = !same_sign;
    for (genvar i = 0; i < MAG_W; i++) begin : g_carry
      assign mag_sum[i] = mag_large[i] ^ addend[i] ^ carry[i];
      assign carry[i+1] = (mag_large[i] && addend[i]) || (mag_large[i] && carry[i]) ||
          (addend[i] && carry[i]);
    end

    assign overflow = same_sign && carry[MAG_W];
    assign g_mag = mag_sum | {MAG_W{overflow}};
    assign g_sign = a_smaller ? sign_b : sign_a;

    assign o_llr[k] = i_g ? {g_sign, g_mag} : {sign_a ^ sign_b, mag_small};
  end

endmodule
