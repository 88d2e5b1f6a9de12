module sop_select
  import sop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_dec_start,

    input logic       i_leaf_valid,
    input llr_vec_t   i_leaf_llr,
    // the payload and crc bit index of a leaf is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input leaf_type_t i_leaf_type,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic         i_kill_valid,
    input logic [L-1:0] i_kill,

    output logic              o_surv_valid,
    output slot_vec_t         o_surv_parent,
    output logic      [L-1:0] o_surv_bit,

    output logic [L-1:0] o_live,
    output metric_vec_t  o_metric,
    output slot_vec_t    o_order
);

  localparam int CHILDREN = 2 * L;
  localparam int INDEX_W = SLOT_W + 1;
  localparam int MAGNITUDE_W = LLR_W;

  // the only pipeline register sits after sort stage 2, so survivors come one
  // cycle after the leaf
  localparam logic [31:0] NET_PIPE_AFTER = 32'h0000_0004;

  logic        [       L-1:0]               live_r;
  logic        [       L-1:0]               live_nxt;
  metric_vec_t                              metric_r;
  metric_vec_t                              metric_nxt;
  slot_vec_t                                order_r;
  slot_vec_t                                order_nxt;

  logic                                     frozen_leaf;
  logic                                     payload_leaf;
  logic                                     net_start;
  metric_vec_t                              charged;
  logic        [       L-1:0]               hard;

  // hard decisions, held for the survivor bits in the next cycle
  logic        [       L-1:0]               hard_r;

  logic        [CHILDREN-1:0]               child_dead;
  logic        [CHILDREN-1:0][METRIC_W-1:0] child_metric;
  logic        [CHILDREN-1:0][ INDEX_W-1:0] child_index;

  logic                                     net_valid;
  logic        [       L-1:0]               surv_dead;
  logic        [       L-1:0][METRIC_W-1:0] surv_metric;
  logic        [       L-1:0][ INDEX_W-1:0] surv_index;
  slot_vec_t                                surv_pair;
  logic        [       L-1:0][       L-1:0] surv_below;
  slot_vec_t                                surv_rank;

  assign frozen_leaf  = i_leaf_valid && (i_leaf_type.kind == LEAF_FROZEN);
  assign payload_leaf = i_leaf_valid && (i_leaf_type.kind == LEAF_PAYLOAD);
  assign net_start    = payload_leaf && !i_dec_start;

  // charged metric of every slot, for a frozen leaf and the charged child
  for (genvar l = 0; l < L; l++) begin : g_charge
    logic [MAGNITUDE_W-1:0] magnitude;
    logic [METRIC_W:0] sum;

    assign hard[l] = i_leaf_llr[l][LLR_W-1];
    // negation finished by the carry into the metric adder
    assign magnitude = i_leaf_llr[l] ^ {MAGNITUDE_W{hard[l]}};
    assign sum = {1'b0, metric_r[l]} + (METRIC_W + 1)'(magnitude) + (METRIC_W + 1)'(hard[l]);
    assign charged[l] = sum[METRIC_W] ? METRIC_MAX : sum[METRIC_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    hard_r <= hard;
  end

  // children, uncharged first in each sibling pair
  for (genvar l = 0; l < L; l++) begin : g_child
    assign child_dead[2*l] = !live_r[l];
    assign child_dead[2*l+1] = !live_r[l];
    assign child_metric[2*l] = metric_r[l];
    assign child_metric[2*l+1] = charged[l];
    assign child_index[2*l] = {order_r[l], 1'b0};
    assign child_index[2*l+1] = {order_r[l], 1'b1};
  end

  sop_select_net #(
      .L         (L),
      .METRIC_W  (METRIC_W),
      .PIPE_AFTER(NET_PIPE_AFTER)
  ) u_net (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (net_start),
      .i_dead  (child_dead),
      .i_metric(child_metric),
      .i_index (child_index),
      .o_valid (net_valid),
      .o_dead  (surv_dead),
      .o_metric(surv_metric),
      .o_index (surv_index),
      .o_pair  (surv_pair)
  );

  // survivor placement: network output s goes to slot s
  // The parent is the input pair of the survivor, and the low index bit marks
  // the charged child, whose bit is the inverse of the hard decision.
  for (genvar s = 0; s < L; s++) begin : g_surv
    assign o_surv_parent[s] = surv_pair[s];
    assign o_surv_bit[s] = hard_r[surv_pair[s]] ^ surv_index[s][0];
  end

  assign o_surv_valid = net_valid;

  function automatic logic index_greater(logic [INDEX_W-1:0] a, logic [INDEX_W-1:0] b);
    logic greater;
    greater = 1'b0;
    for (int i = 0; i < INDEX_W; i++) begin
      greater = (a[i] != b[i]) ? a[i] : greater;
    end
    return greater;
  endfunction

  // new order value: rank of the candidate index among the survivors
  // The candidate indices of the survivors are distinct, so one comparator
  // serves both orders of a pair.
  always_comb begin
    surv_below = '0;
    for (int s = 0; s < L; s++) begin
      for (int other = s + 1; other < L; other++) begin
        surv_below[s][other] = index_greater(surv_index[s], surv_index[other]);
        surv_below[other][s] = !surv_below[s][other];
      end
    end
  end

  always_comb begin
    for (int s = 0; s < L; s++) begin
      surv_rank[s] = '0;
      for (int other = 0; other < L; other++) begin
        surv_rank[s] = surv_rank[s] + SLOT_W'(surv_below[s][other]);
      end
    end
  end

  // per-slot state
  always_comb begin
    live_nxt   = live_r;
    metric_nxt = metric_r;
    order_nxt  = order_r;

    if (i_dec_start) begin
      live_nxt   = L'(1);
      metric_nxt = '0;
      for (int s = 0; s < L; s++) begin
        order_nxt[s] = SLOT_W'(s);
      end
    end else if (net_valid) begin
      live_nxt   = ~surv_dead;
      metric_nxt = surv_metric;
      order_nxt  = surv_rank;
    end else begin
      if (frozen_leaf) begin
        for (int l = 0; l < L; l++) begin
          if (hard[l]) begin
            metric_nxt[l] = charged[l];
          end
        end
      end
      if (i_kill_valid) begin
        live_nxt = live_r & ~i_kill;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r   <= L'(1);
      metric_r <= '0;
      for (int s = 0; s < L; s++) begin
        order_r[s] <= SLOT_W'(s);
      end
    end else begin
      live_r   <= live_nxt;
      metric_r <= metric_nxt;
      order_r  <= order_nxt;
    end
  end

  assign o_live   = live_r;
  assign o_metric = metric_r;
  assign o_order  = order_r;

`ifndef SYNTHESIS
  logic orders_distinct;
  logic surv_counts_ok;
  logic surv_metrics_ok;
  logic surv_parents_ok;

  always_comb begin
    orders_distinct = 1'b1;
    for (int a = 0; a < L; a++) begin
      for (int b = a + 1; b < L; b++) begin
        if (order_r[a] == order_r[b]) begin
          orders_distinct = 1'b0;
        end
      end
    end
  end

  // live survivors number min(L, twice the live parents)
  always_comb begin
    int live_parents;
    int live_survivors;
    live_parents   = $countones(live_r);
    live_survivors = $countones(~surv_dead);
    surv_counts_ok = live_survivors == ((2 * live_parents < L) ? 2 * live_parents : L);
  end

  // a live survivor descends from a live slot and never has a smaller metric
  always_comb begin
    surv_metrics_ok = 1'b1;
    surv_parents_ok = 1'b1;
    for (int s = 0; s < L; s++) begin
      if (surv_metric[s] < metric_r[o_surv_parent[s]]) begin
        surv_metrics_ok = 1'b0;
      end
      if (!surv_dead[s] && !live_r[o_surv_parent[s]]) begin
        surv_parents_ok = 1'b0;
      end
    end
  end

  order_values_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) orders_distinct);

  surv_after_payload_leaf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_surv_valid |-> $past(payload_leaf));

  payload_leaf_gives_surv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      payload_leaf && !i_dec_start |=> o_surv_valid);

  no_leaf_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_surv_valid |-> !i_leaf_valid);

  no_kill_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_surv_valid |-> !i_kill_valid);

  no_start_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_surv_valid |-> !i_dec_start);

  kill_only_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_kill_valid |-> (i_kill & ~live_r) == '0);

  surv_live_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_surv_valid |-> surv_counts_ok);

  surv_metric_not_below_parent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_surv_valid |-> surv_metrics_ok);

  surv_parent_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_surv_valid |-> surv_parents_ok);
`endif

endmodule
