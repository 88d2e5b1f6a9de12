module sop_ldpc_output
  import sop_ldpc_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_cfg_valid,
    input out_cfg_t i_cfg,

    // hard decisions, one column a transfer
    input  logic              i_hd_valid,
    output logic              o_hd_ready,
    input  logic [ LANES-1:0] i_hd,
    input  logic              i_hd_last,
    input  logic [ITER_W-1:0] i_iterations,
    input  logic              i_stop_met,

    // header and payload beats to the result formatter
    output logic        o_res_valid,
    input  logic        i_res_ready,
    output logic [63:0] o_res_data,
    output logic        o_res_last
);

endmodule
