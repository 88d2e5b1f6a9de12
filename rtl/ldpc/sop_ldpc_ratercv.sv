module sop_ldpc_ratercv
  import sop_ldpc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // soft-bit stream
    input  logic        i_llr_tvalid,
    output logic        o_llr_tready,
    input  logic [63:0] i_llr_tdata,
    input  logic        i_llr_tlast,

    // one job per packet
    input  logic     i_job_valid,
    output logic     o_job_ready,
    input  rcv_job_t i_job,
    output logic     o_done,
    output logic     o_length_error,

    // combine requests
    output logic      o_req_valid,
    input  logic      i_req_ready,
    output harq_req_t o_req
);

endmodule
