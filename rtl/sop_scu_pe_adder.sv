// The stage is kept as its own block in synthesis. Flattened, the mapper rebuilds the
// ripple chains of the f/g element as lookahead trees of more than twice the cells.
(* keep_hierarchy *)
module sop_scu_pe_adder (
    input  logic i_mag_a,
    input  logic i_mag_b,
    input  logic i_add,
    input  logic i_carry,
    input  logic i_differ,
    output logic o_carry,
    output logic o_differ,
    output logic o_sum
);

  logic addend;
  logic propagate;

  // a + b or a + ~b, the carry in is set for the difference
  assign addend = i_add ? i_mag_b : !i_mag_b;
  assign propagate = i_mag_a ^ addend;
  assign o_sum = propagate ^ i_carry;
  assign o_carry = (i_mag_a && addend) || (i_mag_a && i_carry) || (addend && i_carry);

  // set when the difference has a one at or below this bit
  assign o_differ = i_differ || !propagate;

endmodule
