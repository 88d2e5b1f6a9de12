// Kept as its own block in synthesis. Merged into sop_scu it maps to more cells, and the
// per-unit report no longer shows it.
(* keep_hierarchy *)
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
    logic add;
    logic [MAG_W:0] carry;
    logic [MAG_W:0] differ;
    logic [MAG_W-1:0] sum;
    logic a_smaller;
    logic negate;
    logic saturate;
    logic take_a;
    logic take_b;
    logic [MAG_W-1:0] mag;
    logic sign;

    // operands are sign-magnitude, and the sign of a is flipped for g with u = 1
    assign sign_a = i_a[k][LLR_W-1] ^ (i_g && i_u[k]);
    assign sign_b = i_b[k][LLR_W-1];

    // g adds magnitudes of equal signs, every other case forms |a| - |b|
    assign add = i_g && (sign_a == sign_b);
    assign carry[0] = !add;
    assign differ[0] = 1'b0;

    for (genvar i = 0; i < MAG_W; i++) begin : g_adder
      sop_scu_pe_adder u_adder (
          .i_mag_a (i_a[k][i]),
          .i_mag_b (i_b[k][i]),
          .i_add   (add),
          .i_carry (carry[i]),
          .i_differ(differ[i]),
          .o_carry (carry[i+1]),
          .o_differ(differ[i+1]),
          .o_sum   (sum[i])
      );
    end

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_differ;
    assign unused_differ = differ[MAG_W];
    /* verilator lint_on UNUSEDSIGNAL */

    // a borrow out of the difference means |a| < |b|
    assign a_smaller = !carry[MAG_W];
    assign negate = i_g && !add && a_smaller;
    assign saturate = add && carry[MAG_W];
    assign take_a = !i_g && a_smaller;
    assign take_b = !i_g && !a_smaller;

    for (genvar i = 0; i < MAG_W; i++) begin : g_output
      sop_scu_pe_output u_output (
          .i_sum     (sum[i]),
          .i_differ  (differ[i]),
          .i_mag_a   (i_a[k][i]),
          .i_mag_b   (i_b[k][i]),
          .i_g       (i_g),
          .i_negate  (negate),
          .i_saturate(saturate),
          .i_take_a  (take_a),
          .i_take_b  (take_b),
          .o_mag     (mag[i])
      );
    end

    // g takes the sign of the larger magnitude, and of a when they are equal
    assign sign = i_g ? (a_smaller ? sign_b : sign_a) : sign_a ^ sign_b;
    assign o_llr[k] = {sign, mag};
  end

endmodule
