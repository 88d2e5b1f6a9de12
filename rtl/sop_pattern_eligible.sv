module sop_pattern_eligible
  import sop_pkg::*;
  import sop_pattern_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_valid,
    input logic [ LEAF_W-1:0] i_u,
    input logic [N_LOG_W-1:0] i_n_log,
    input logic [ LEAF_W-1:0] i_bound,
    input logic               i_keep_high,
    input logic [BOUND_W-1:0] i_u_min,

    output logic o_eligible
);

  logic [SHIFT_W-1:0] align;
  logic [ LEAF_W-1:0] u_aligned;
  logic [ LEAF_W-1:0] position;
  logic               below_bound;
  logic               in_code;
  logic               eligible_nxt;
  logic               eligible_r;

  // interleaver position of u, scaled to the 512-bit code
  assign align = SHIFT_W'(N_LOG_W'(N_LOG_MAX) - i_n_log);
  assign u_aligned = i_u << align;
  assign position = {SUBBLOCK_INV[u_aligned[LEAF_W-1-:BLOCK_W]], u_aligned[OFFSET_W-1:0]};

  assign below_bound = position < i_bound;
  assign in_code = (i_u >> i_n_log) == '0;
  assign eligible_nxt = in_code && ({1'b0, i_u} >= i_u_min) && (below_bound != i_keep_high);

  always_ff @(posedge i_clk) begin
    eligible_r <= eligible_nxt;
  end

  assign o_eligible = eligible_r;

`ifndef SYNTHESIS
  a_n_log_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_n_log >= N_LOG_W'(N_LOG_MIN) && i_n_log <= N_LOG_W'(N_LOG_MAX));
  a_bound_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (i_bound & ~(LEAF_W'('1) << align)) == '0);
`endif

endmodule
