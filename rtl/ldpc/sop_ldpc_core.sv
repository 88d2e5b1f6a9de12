module sop_ldpc_core
  import sop_ldpc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // code block
    input  logic     i_dec_start,
    input  dec_cfg_t i_dec_cfg,
    output logic     o_dec_done,

    // loader writes
    input logic      i_load_valid,
    input app_load_t i_load,

    // edge sequence
    output logic  o_graph_start,
    output logic  o_graph_stop,
    input  logic  i_edge_valid,
    output logic  o_edge_ready,
    input  edge_t i_edge,

    // shift network
    output logic                        o_shift_valid,
    output logic [  Z_W-1:0]            o_shift_z,
    output logic [  Z_W-1:0]            o_shift_delta,
    output logic [LANES-1:0][APP_W-1:0] o_shift_data,
    input  logic                        i_shift_valid,
    input  logic [LANES-1:0][APP_W-1:0] i_shift_data,

    // lanes
    output logic                               o_lane_start,
    output logic                               o_lane_issue_valid,
    output lane_issue_t                        o_lane_issue,
    output logic                               o_lane_write_valid,
    output lane_write_t                        o_lane_write,
    input  logic        [LANES-1:0][APP_W-1:0] i_lane_app,
    input  logic                               i_lane_parity_valid,
    input  logic                               i_lane_parity_ok,
    input  logic                               i_lane_flip_valid,
    input  logic                               i_lane_flip,

    // hard decisions of the information columns
    output logic              o_hd_valid,
    input  logic              i_hd_ready,
    output logic [ LANES-1:0] o_hd,
    output logic              o_hd_last,
    output logic [ITER_W-1:0] o_iterations,
    output logic              o_stop_met
);

endmodule
