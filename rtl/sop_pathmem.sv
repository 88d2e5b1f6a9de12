module sop_pathmem
  import sop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic           i_dec_start,
    input logic [K_W-1:0] i_dec_k,

    input  logic               i_ptr_set_valid,
    input  logic [N_LOG_W-1:0] i_ptr_set_level,
    output row_ptr_t           o_row_ptr,

    input logic       i_leaf_valid,
    input leaf_type_t i_leaf_type,

    input logic         i_surv_valid,
    input slot_vec_t    i_surv_parent,
    input logic [L-1:0] i_surv_bit,

    input logic                i_outcome_valid,
    input result_status_e      i_outcome_status,
    input logic [  SLOT_W-1:0] i_outcome_slot,
    input logic [METRIC_W-1:0] i_outcome_metric,

    output logic                o_dec_done,
    output result_status_e      o_dec_status,
    output logic [METRIC_W-1:0] o_dec_metric,
    output logic [   K_MAX-1:0] o_dec_payload
);

endmodule
