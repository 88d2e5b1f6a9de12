module sop_pattern
  import sop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_cmd_valid,
    output logic             o_cmd_ready,
    input  logic [BUF_W-1:0] i_cmd_buf,
    input  job_t             i_cmd_job,
    output logic             o_done,

    input  logic             i_dec_start,
    input  logic [BUF_W-1:0] i_dec_buf,
    output logic             o_leaf_type_valid,
    output leaf_type_t       o_leaf_type,
    input  logic             i_leaf_type_pop
);

endmodule
