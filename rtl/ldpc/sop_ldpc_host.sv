module sop_ldpc_host
  import sop_ldpc_pkg::*;
#(
    parameter int HARQ_WORDS = HARQ_WORDS_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // register port
    input  logic        i_axil_awvalid,
    output logic        o_axil_awready,
    input  logic [ 7:0] i_axil_awaddr,
    input  logic [ 2:0] i_axil_awprot,
    input  logic        i_axil_wvalid,
    output logic        o_axil_wready,
    input  logic [31:0] i_axil_wdata,
    input  logic [ 3:0] i_axil_wstrb,
    output logic        o_axil_bvalid,
    input  logic        i_axil_bready,
    output logic [ 1:0] o_axil_bresp,
    input  logic        i_axil_arvalid,
    output logic        o_axil_arready,
    input  logic [ 7:0] i_axil_araddr,
    input  logic [ 2:0] i_axil_arprot,
    output logic        o_axil_rvalid,
    input  logic        i_axil_rready,
    output logic [31:0] o_axil_rdata,
    output logic [ 1:0] o_axil_rresp,

    // job and result streams
    input  logic        i_job_tvalid,
    output logic        o_job_tready,
    input  logic [63:0] i_job_tdata,
    output logic        o_res_tvalid,
    input  logic        i_res_tready,
    output logic [63:0] o_res_tdata,
    output logic        o_res_tlast,
    output logic        o_irq,

    // combine stage
    output logic                         o_rcv_valid,
    input  logic                         i_rcv_ready,
    output rcv_job_t                     o_rcv_job,
    input  logic                         i_rcv_done,
    input  logic                         i_rcv_length_error,
    output logic                         o_comb_start,
    output logic                         o_comb_new,
    output logic     [     REGION_W-1:0] o_comb_base,
    output logic     [REGION_WORD_W-1:0] o_comb_words,
    input  logic                         i_comb_done,

    // load, decode and readout stage
    output logic      o_load_start,
    output load_cfg_t o_load_cfg,
    input  logic      i_load_done,
    output logic      o_dec_start,
    output dec_cfg_t  o_dec_cfg,
    output out_cfg_t  o_out_cfg,
    input  logic      i_dec_done,

    // decoded results from the output buffers
    input  logic        i_out_valid,
    output logic        o_out_ready,
    input  logic [63:0] i_out_data,
    input  logic        i_out_last
);

endmodule
