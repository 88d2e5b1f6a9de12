// kept as its own block for the same reason as sop_ldpc_lane_add
(* keep_hierarchy *)
module sop_ldpc_lane_less (
    input  logic i_a,
    input  logic i_b,
    input  logic i_less,
    output logic o_less
);

  // a < b so far, decided by this bit where the bits differ
  assign o_less = (!i_a && i_b) || (!i_a && i_less) || (i_b && i_less);

endmodule
