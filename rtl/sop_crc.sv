module sop_crc
  import sop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_dec_start,
    input logic [   K_W-1:0] i_dec_k,
    input logic [RNTI_W-1:0] i_dec_rnti,

    input logic       i_leaf_valid,
    input llr_vec_t   i_leaf_llr,
    input leaf_type_t i_leaf_type,

    input logic         i_surv_valid,
    input slot_vec_t    i_surv_parent,
    input logic [L-1:0] i_surv_bit,

    input logic [L-1:0] i_live,
    input metric_vec_t  i_metric,
    input slot_vec_t    i_order,

    input logic i_tree_done,

    output logic         o_kill_valid,
    output logic [L-1:0] o_kill,
    output logic         o_early_stop,

    output logic                o_outcome_valid,
    output result_status_e      o_outcome_status,
    output logic [  SLOT_W-1:0] o_outcome_slot,
    output logic [METRIC_W-1:0] o_outcome_metric
);

endmodule
