module sop_ldpc_lanes
  import sop_ldpc_pkg::*;
(
    input logic           i_clk,
    input logic           i_rst_n,
    input logic           i_start,
    input logic [Z_W-1:0] i_z,

    // phase 1, APP vector three cycles after its issue
    input logic                               i_issue_valid,
    input lane_issue_t                        i_issue,
    input logic        [LANES-1:0][APP_W-1:0] i_app,

    // phase 2, new APP vector two cycles after its write
    input  logic                               i_write_valid,
    input  lane_write_t                        i_write,
    output logic        [LANES-1:0][APP_W-1:0] o_app_new,

    // stop rule
    output logic o_parity_valid,
    output logic o_parity_ok,
    output logic o_flip_valid,
    output logic o_flip
);

endmodule
