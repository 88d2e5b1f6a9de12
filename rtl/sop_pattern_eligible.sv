module sop_pattern_eligible
  import sop_pkg::*;
  import sop_pattern_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_valid,
    input logic [ LEAF_W-1:0] i_u,
    input logic [N_LOG_W-1:0] i_n_log,
    input logic [BOUND_W-1:0] i_jinv_min,
    input logic [BOUND_W-1:0] i_jinv_limit,
    input logic [BOUND_W-1:0] i_u_min,

    output logic o_eligible
);

  localparam int BLOCK_W = 5;
  localparam int SHIFT_W = 3;

  logic [SHIFT_W-1:0] shift;
  logic [BLOCK_W-1:0] block;
  logic [ LEAF_W-1:0] offset_mask;
  logic [ LEAF_W-1:0] jinv;
  logic [BOUND_W-1:0] code_len;
  logic               eligible_nxt;
  logic               eligible_r;

  // inverse sub-block interleaver
  assign shift = SHIFT_W'(i_n_log - N_LOG_W'(N_LOG_MIN));
  assign block = BLOCK_W'(i_u >> shift);
  assign offset_mask = ~(LEAF_W'('1) << shift);
  assign jinv = (LEAF_W'(SUBBLOCK_INV[block]) << shift) | (i_u & offset_mask);

  // bounds
  assign code_len = BOUND_W'(1) << i_n_log;
  assign eligible_nxt = ({1'b0, i_u} < code_len) && ({1'b0, i_u} >= i_u_min) &&
      ({1'b0, jinv} >= i_jinv_min) && ({1'b0, jinv} < i_jinv_limit);

  always_ff @(posedge i_clk) begin
    eligible_r <= eligible_nxt;
  end

  assign o_eligible = eligible_r;

`ifndef SYNTHESIS
  a_n_log_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_n_log >= N_LOG_W'(N_LOG_MIN) && i_n_log <= N_LOG_W'(N_LOG_MAX));
  a_bounds_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_jinv_min <= i_jinv_limit && i_jinv_limit <= code_len);
`endif

endmodule
