// kept as its own block for the same reason as sop_scu_pe_adder
(* keep_hierarchy *)
module sop_scu_pe_output (
    input  logic i_sum,
    input  logic i_differ,
    input  logic i_mag_a,
    input  logic i_mag_b,
    input  logic i_g,
    input  logic i_negate,
    input  logic i_saturate,
    input  logic i_take_a,
    input  logic i_take_b,
    output logic o_mag
);

  logic g_mag;

  // two's complement negation flips every bit above the lowest one
  assign g_mag = (i_sum ^ (i_negate && i_differ)) || i_saturate;
  assign o_mag = (i_g && g_mag) || (i_take_a && i_mag_a) || (i_take_b && i_mag_b);

endmodule
