// Kept as its own block in synthesis, so that a two-way select with both enables given
// maps to one and-or cell a bit instead of the two cells of a flattened multiplexer.
(* keep_hierarchy *)
module sop_ldpc_lane_select #(
    parameter int WIDTH = 5
) (
    input  logic [WIDTH-1:0] i_a,
    input  logic             i_take_a,
    input  logic [WIDTH-1:0] i_b,
    input  logic             i_take_b,
    output logic [WIDTH-1:0] o_out
);

  assign o_out = (i_a & {WIDTH{i_take_a}}) | (i_b & {WIDTH{i_take_b}});

endmodule
