// kept as its own block for the same reason as sop_ldpc_lane_ripple
(* keep_hierarchy *)
module sop_ldpc_lane_less #(
    parameter int WIDTH = 3
) (
    input  logic [WIDTH-1:0] i_a,
    input  logic [WIDTH-1:0] i_b,
    input  logic             i_less,
    output logic             o_less
);

  logic [WIDTH:0] less;

  // a < b so far, decided by each bit where a and b differ
  assign less[0] = i_less;

  for (genvar i = 0; i < WIDTH; i++) begin : g_bit
    assign less[i+1] = (!i_a[i] && i_b[i]) || (!i_a[i] && less[i]) || (i_b[i] && less[i]);
  end

  assign o_less = less[WIDTH];

endmodule
