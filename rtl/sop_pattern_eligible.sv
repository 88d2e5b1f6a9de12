module sop_pattern_eligible
  import sop_pkg::*;
  import sop_pattern_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_valid,
    input logic [  LEAF_W-1:0] i_u,
    input logic [ N_LOG_W-1:0] i_n_log,
    input logic [  BLOCKS-1:0] i_block_full,
    input logic [ BLOCK_W-1:0] i_edge_block,
    input logic [OFFSET_W-1:0] i_edge_offset,
    input logic                i_edge_keep_high,
    input logic [ BOUND_W-1:0] i_u_min,

    output logic o_eligible
);

  logic [ SHIFT_W-1:0] shift;
  logic [ BLOCK_W-1:0] block;
  logic [OFFSET_W-1:0] offset;
  logic [ BOUND_W-1:0] code_len;
  logic                edge_pass;
  logic                eligible_nxt;
  logic                eligible_r;

  // u block and offset within the block
  assign shift = SHIFT_W'(i_n_log - N_LOG_W'(N_LOG_MIN));
  assign block = BLOCK_W'(i_u >> shift);
  assign offset = OFFSET_W'(i_u) & ~(OFFSET_W'('1) << shift);

  // the bound on the interleaver position cuts through one block only
  assign edge_pass = i_edge_keep_high ? offset >= i_edge_offset : offset < i_edge_offset;
  assign code_len = BOUND_W'(1) << i_n_log;
  assign eligible_nxt = ({1'b0, i_u} < code_len) && ({1'b0, i_u} >= i_u_min) &&
      (i_block_full[block] || (block == i_edge_block && edge_pass));

  always_ff @(posedge i_clk) begin
    eligible_r <= eligible_nxt;
  end

  assign o_eligible = eligible_r;

`ifndef SYNTHESIS
  a_n_log_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_n_log >= N_LOG_W'(N_LOG_MIN) && i_n_log <= N_LOG_W'(N_LOG_MAX));
  a_edge_offset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (i_edge_offset & (OFFSET_W'('1) << shift)) == '0);
`endif

endmodule
