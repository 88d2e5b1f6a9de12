// Kept as its own block in synthesis, so that each copy of the selects stays a separate flop
// and the flow does not hang a buffer tree on one shared copy.
(* keep_hierarchy *)
module sop_ldpc_shift_hold #(
    parameter int WIDTH = 36
) (
    input  logic             i_clk,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  logic [WIDTH-1:0] data_r;

  always_ff @(posedge i_clk) begin
    data_r <= i_data;
  end

  assign o_data = data_r;

endmodule
