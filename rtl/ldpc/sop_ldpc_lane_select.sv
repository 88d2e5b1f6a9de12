// Kept as its own block in synthesis, so that a two-way select with both enables
// given maps to one and-or cell instead of the two cells of a flattened mux.
(* keep_hierarchy *)
module sop_ldpc_lane_select (
    input  logic i_a,
    input  logic i_take_a,
    input  logic i_b,
    input  logic i_take_b,
    output logic o_out
);

  assign o_out = (i_a && i_take_a) || (i_b && i_take_b);

endmodule
