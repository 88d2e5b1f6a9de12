module sop_ldpc_graph
  import sop_ldpc_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_start,
    input  logic     i_stop,
    input  dec_cfg_t i_cfg,
    output logic     o_edge_valid,
    input  logic     i_edge_ready,
    output edge_t    o_edge
);

endmodule
