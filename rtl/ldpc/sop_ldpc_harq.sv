module sop_ldpc_harq
  import sop_ldpc_pkg::*;
#(
    parameter int HARQ_WORDS = HARQ_WORDS_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // combine
    input  logic                          i_comb_start,
    input  logic                          i_comb_new,
    input  logic      [     REGION_W-1:0] i_comb_base,
    input  logic      [REGION_WORD_W-1:0] i_comb_words,
    input  logic                          i_req_valid,
    output logic                          o_req_ready,
    input  harq_req_t                     i_req,
    output logic                          o_comb_done,

    // load into the APP memory
    input  logic      i_load_start,
    input  load_cfg_t i_load_cfg,
    output logic      o_load_done,
    output logic      o_app_valid,
    output app_load_t o_app
);

endmodule
