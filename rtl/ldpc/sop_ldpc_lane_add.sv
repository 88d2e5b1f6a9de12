// Kept as its own block in synthesis. Flattened, the mapper rebuilds the ripple
// chains of the lane as lookahead trees of about twice the cells.
(* keep_hierarchy *)
module sop_ldpc_lane_add (
    input  logic i_a,
    input  logic i_b,
    input  logic i_carry,
    output logic o_sum,
    output logic o_carry
);

  assign o_sum   = i_a ^ i_b ^ i_carry;
  assign o_carry = (i_a && i_b) || (i_a && i_carry) || (i_b && i_carry);

endmodule
