module sop_ratercv
  import sop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic              i_llr_tvalid,
    output logic              o_llr_tready,
    input  logic [WORD_W-1:0] i_llr_tdata,
    input  logic              i_llr_tlast,

    input  logic             i_cmd_valid,
    output logic             o_cmd_ready,
    input  logic             i_cmd_drop,
    input  logic [BUF_W-1:0] i_cmd_buf,
    input  job_t             i_cmd_job,
    output logic             o_done_valid,
    output logic             o_done_len_err,

    input  logic                   i_chan_rd_en,
    input  logic [      BUF_W-1:0] i_chan_rd_buf,
    input  logic [CHAN_ADDR_W-1:0] i_chan_rd_addr,
    output logic [     WORD_W-1:0] o_chan_rd_data_lo,
    output logic [     WORD_W-1:0] o_chan_rd_data_hi
);

endmodule
