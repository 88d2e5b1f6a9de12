module sop_host
  import sop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic [            2:0] i_axil_awprot,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    input  logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [            3:0] i_axil_wstrb,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    output logic [            1:0] o_axil_bresp,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic [            2:0] i_axil_arprot,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,

    input  logic              i_job_tvalid,
    output logic              o_job_tready,
    input  logic [WORD_W-1:0] i_job_tdata,

    output logic              o_res_tvalid,
    input  logic              i_res_tready,
    output logic [WORD_W-1:0] o_res_tdata,
    output logic              o_res_tlast,

    output logic o_irq,

    // load stage
    output logic             o_rx_cmd_valid,
    input  logic             i_rx_cmd_ready,
    output logic             o_rx_cmd_drop,
    output logic [BUF_W-1:0] o_rx_cmd_buf,
    output job_t             o_load_job,
    input  logic             i_rx_done_valid,
    input  logic             i_rx_done_len_err,
    output logic             o_pat_cmd_valid,
    input  logic             i_pat_cmd_ready,
    output logic [BUF_W-1:0] o_pat_cmd_buf,
    input  logic             i_pat_done,

    // decode stage
    output logic                o_dec_start,
    output logic [   BUF_W-1:0] o_dec_buf,
    output job_t                o_dec_job,
    input  logic                i_dec_done,
    input  result_status_e      i_dec_status,
    input  logic [METRIC_W-1:0] i_dec_metric,
    input  logic [   K_MAX-1:0] i_dec_payload
);

endmodule
