module sop_scu
  import sop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_dec_start,
    input logic [  BUF_W-1:0] i_dec_buf,
    input logic [N_LOG_W-1:0] i_dec_n_log,
    input logic               i_abort,

    output logic                   o_chan_rd_en,
    output logic [      BUF_W-1:0] o_chan_rd_buf,
    output logic [CHAN_ADDR_W-1:0] o_chan_rd_addr,
    input  logic [     WORD_W-1:0] i_chan_rd_data_lo,
    input  logic [     WORD_W-1:0] i_chan_rd_data_hi,

    input  logic       i_leaf_type_valid,
    input  leaf_type_t i_leaf_type,
    output logic       o_leaf_type_pop,

    input  row_ptr_t           i_row_ptr,
    output logic               o_ptr_set_valid,
    output logic [N_LOG_W-1:0] o_ptr_set_level,
    input  logic [      L-1:0] i_live,

    output logic       o_leaf_valid,
    output llr_vec_t   o_leaf_llr,
    output leaf_type_t o_leaf_type,

    input logic         i_surv_valid,
    input logic [L-1:0] i_surv_bit,

    output logic o_tree_done
);

endmodule
