module tb_core_graph
  import sop_ldpc_pkg::*;
  import tb_core_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_start,
    input  logic     i_stop,
    input  dec_cfg_t i_cfg,
    output logic     o_edge_valid,
    input  logic     i_edge_ready,
    output edge_t    o_edge
);

  logic active;
  int   next_edge;

  function automatic edge_t table_edge(int index);
    edge_t value;
    value.col       = COL_W'(edge_col[index]);
    value.shift     = Z_W'(edge_shift[index]);
    value.index     = EDGE_W'(index);
    value.layer     = LAYER_W'(edge_layer[index]);
    value.pos       = POS_W'(edge_pos[index]);
    value.first     = (index == layer_start[edge_layer[index]]);
    value.last      = (index == layer_start[edge_layer[index]+1] - 1);
    value.iter_last = (index == edges - 1);
    return value;
  endfunction

  // edges of the decoded layers in table order, once per iteration, with random gaps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active       <= 1'b0;
      o_edge_valid <= 1'b0;
      next_edge    <= 0;
    end else if (i_start) begin
      active       <= 1'b1;
      o_edge_valid <= 1'b1;
      o_edge       <= table_edge(0);
      next_edge    <= (edges == 1) ? 0 : 1;
    end else if (i_stop) begin
      active       <= 1'b0;
      o_edge_valid <= 1'b0;
    end else if (active && (!o_edge_valid || i_edge_ready)) begin
      if ($urandom_range(99) < gap_percent) begin
        o_edge_valid <= 1'b0;
      end else begin
        o_edge_valid <= 1'b1;
        o_edge       <= table_edge(next_edge);
        next_edge    <= (next_edge == edges - 1) ? 0 : next_edge + 1;
      end
    end
  end

  // the configuration is the testbench's
  /* verilator lint_off UNUSEDSIGNAL */
  dec_cfg_t unused_cfg;
  assign unused_cfg = i_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
