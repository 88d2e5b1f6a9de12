module sop_select
  import sop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_dec_start,

    input logic       i_leaf_valid,
    input llr_vec_t   i_leaf_llr,
    input leaf_type_t i_leaf_type,

    input logic         i_kill_valid,
    input logic [L-1:0] i_kill,

    output logic         o_surv_valid,
    output slot_vec_t    o_surv_parent,
    output logic [L-1:0] o_surv_bit,

    output logic [L-1:0] o_live,
    output metric_vec_t  o_metric,
    output slot_vec_t    o_order
);

endmodule
