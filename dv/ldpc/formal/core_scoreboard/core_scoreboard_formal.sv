module core_scoreboard_formal
  import sop_ldpc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                             i_dec_start,
    input dec_cfg_t                         i_dec_cfg,
    input logic                             i_load_valid,
    input app_load_t                        i_load,
    input logic                             i_edge_valid,
    input edge_t                            i_edge,
    input logic      [LANES-1:0][APP_W-1:0] i_shift_data,
    input logic      [LANES-1:0][APP_W-1:0] i_lane_app,
    input logic                             i_lane_parity_ok,
    input logic                             i_lane_flip,
    input logic                             i_hd_ready,

    // the solver picks one issued edge to follow
    input logic i_track
);

  localparam int SLOTS = 3;
  localparam int COUNT_W = 7;
  localparam int DEGREE_W = 5;
  localparam int ITER_LAYERS_MIN = SLOTS + 1;

  logic graph_start;
  logic graph_stop;
  logic edge_ready;
  logic shift_valid;
  logic issue;
  logic pop;
  lane_write_t lane_write;
  logic dec_done;

  // outputs and fields the checks do not look at
  /* verilator lint_off UNUSEDSIGNAL */
  logic lane_start;
  lane_issue_t lane_issue;
  logic [Z_W-1:0] shift_z;
  logic [Z_W-1:0] shift_delta;
  logic [LANES-1:0][APP_W-1:0] shift_out;
  logic hd_valid;
  logic [LANES-1:0] hd;
  logic hd_last;
  logic [ITER_W-1:0] iterations;
  logic stop_met;
  /* verilator lint_on UNUSEDSIGNAL */

  // shifter and lanes answer after their fixed latencies
  logic [SHIFT_LATENCY-1:0] shift_pipe_r;
  logic [ISSUE_TO_APP:0] parity_pipe_r;
  logic [WRITE_TO_APP-1:0] pop_pipe_r;
  logic [WRITE_TO_APP-1:0] pop_last_pipe_r;

  sop_ldpc_core u_core (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_dec_start        (i_dec_start),
      .i_dec_cfg          (i_dec_cfg),
      .o_dec_done         (dec_done),
      .i_load_valid       (i_load_valid),
      .i_load             (i_load),
      .o_graph_start      (graph_start),
      .o_graph_stop       (graph_stop),
      .i_edge_valid       (i_edge_valid),
      .o_edge_ready       (edge_ready),
      .i_edge             (i_edge),
      .o_shift_valid      (shift_valid),
      .o_shift_z          (shift_z),
      .o_shift_delta      (shift_delta),
      .o_shift_data       (shift_out),
      .i_shift_valid      (shift_pipe_r[SHIFT_LATENCY-1]),
      .i_shift_data       (i_shift_data),
      .o_lane_start       (lane_start),
      .o_lane_issue_valid (issue),
      .o_lane_issue       (lane_issue),
      .o_lane_write_valid (pop),
      .o_lane_write       (lane_write),
      .i_lane_app         (i_lane_app),
      .i_lane_parity_valid(parity_pipe_r[ISSUE_TO_APP]),
      .i_lane_parity_ok   (i_lane_parity_ok),
      .i_lane_flip_valid  (pop_pipe_r[WRITE_TO_APP-1]),
      .i_lane_flip        (i_lane_flip),
      .o_hd_valid         (hd_valid),
      .i_hd_ready         (i_hd_ready),
      .o_hd               (hd),
      .o_hd_last          (hd_last),
      .o_iterations       (iterations),
      .o_stop_met         (stop_met)
  );

  // APP memory ports
  logic app_read;
  logic [COL_W-1:0] app_read_col;
  logic app_write;
  logic [COL_W-1:0] app_write_col;
  logic load_write_r;
  logic decode_write;

  assign app_read = u_core.app_rd_en;
  assign app_read_col = u_core.app_rd_addr;
  assign app_write = u_core.app_wr_en;
  assign app_write_col = u_core.app_wr_addr;
  assign decode_write = app_write && !load_write_r;

  // code block and graph unit
  logic busy_r;
  logic graph_run_r;
  logic stopped_r;
  logic [Z_W-1:0] z_r;
  logic edge_accept;
  logic edge_wait_r;
  edge_t edge_held_r;
  /* verilator lint_off UNUSEDSIGNAL */
  edge_t staged_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // layer structure of the edge stream
  logic in_layer_r;
  logic [DEGREE_W-1:0] degree_r;
  logic [2:0] iter_layers_r;

  // shadow of the issue order
  logic [COUNT_W-1:0] open_pops_r;
  logic [COUNT_W-1:0] open_writes_r;
  logic [2:0] open_layers_r;
  logic [1:0] slot_next_r;
  logic [1:0] slot_cur_r;
  logic [1:0] slot_expected;

  // edges are numbered in their index field, the solver picks one issued edge to follow
  logic [EDGE_W-1:0] accepted_r;
  logic [EDGE_W-1:0] issued_r;
  logic [EDGE_W-1:0] popped_r;
  logic [LAYER_W-1:0] layer_r;
  logic [WRITE_TO_APP-1:0][EDGE_W-1:0] pop_index_pipe_r;
  logic track_start;
  logic track_r;
  lane_write_t track_write_r;
  logic [COL_W-1:0] track_col_r;
  logic track_pop;
  logic track_write;

  assign edge_accept = i_edge_valid && edge_ready;
  assign slot_expected = lane_issue.first ? slot_next_r : slot_cur_r;
  assign track_start = issue && i_track && !track_r;
  assign track_pop = pop && track_r && lane_write.index == track_write_r.index;
  assign track_write = decode_write && track_r
      && pop_index_pipe_r[WRITE_TO_APP-1] == track_write_r.index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_pipe_r     <= '0;
      parity_pipe_r    <= '0;
      pop_pipe_r       <= '0;
      pop_last_pipe_r  <= '0;
      pop_index_pipe_r <= '0;
      load_write_r     <= 1'b0;
      busy_r           <= 1'b0;
      edge_wait_r      <= 1'b0;
    end else begin
      shift_pipe_r     <= {shift_pipe_r[SHIFT_LATENCY-2:0], shift_valid};
      parity_pipe_r    <= {parity_pipe_r[ISSUE_TO_APP-1:0], issue && lane_issue.last};
      pop_pipe_r       <= {pop_pipe_r[WRITE_TO_APP-2:0], pop};
      pop_last_pipe_r  <= {pop_last_pipe_r[WRITE_TO_APP-2:0], pop && lane_write.last};
      pop_index_pipe_r <= {pop_index_pipe_r[WRITE_TO_APP-2:0], lane_write.index};
      load_write_r     <= i_load_valid;
      busy_r           <= i_dec_start || (busy_r && !dec_done);
      edge_wait_r      <= i_edge_valid && !edge_ready && !graph_stop;
    end
    edge_held_r <= i_edge;
    if (edge_accept) begin
      staged_r <= i_edge;
    end
    if (i_dec_start) begin
      z_r <= i_dec_cfg.z;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_dec_start) begin
      graph_run_r   <= 1'b0;
      stopped_r     <= 1'b0;
      in_layer_r    <= 1'b0;
      degree_r      <= '0;
      iter_layers_r <= '0;
      open_pops_r   <= '0;
      open_writes_r <= '0;
      open_layers_r <= '0;
      slot_next_r   <= '0;
      slot_cur_r    <= '0;
      accepted_r    <= '0;
      issued_r      <= '0;
      popped_r      <= '0;
      layer_r       <= '0;
      track_r       <= 1'b0;
    end else begin
      graph_run_r <= (graph_run_r || graph_start) && !graph_stop;
      stopped_r   <= stopped_r || graph_stop;

      if (edge_accept) begin
        accepted_r <= accepted_r + 1'b1;
        layer_r    <= i_edge.last ? layer_r + 1'b1 : layer_r;
        in_layer_r <= !i_edge.last;
        degree_r   <= i_edge.last ? '0 : degree_r + 1'b1;
        if (i_edge.iter_last) begin
          iter_layers_r <= '0;
        end else if (i_edge.last && iter_layers_r != 3'(ITER_LAYERS_MIN)) begin
          iter_layers_r <= iter_layers_r + 1'b1;
        end
      end

      open_pops_r <= open_pops_r + COUNT_W'(issue) - COUNT_W'(pop);
      open_writes_r <= open_writes_r + COUNT_W'(issue) - COUNT_W'(decode_write);
      open_layers_r <= open_layers_r + 3'(issue && lane_issue.first)
          - 3'(decode_write && pop_last_pipe_r[WRITE_TO_APP-1]);
      if (issue && lane_issue.first) begin
        slot_cur_r  <= slot_next_r;
        slot_next_r <= (slot_next_r == 2'(SLOTS - 1)) ? '0 : slot_next_r + 1'b1;
      end

      if (issue) begin
        issued_r <= issued_r + 1'b1;
      end
      if (pop) begin
        popped_r <= popped_r + 1'b1;
      end
      if (track_start) begin
        track_r <= 1'b1;
        track_col_r <= staged_r.col;
        track_write_r <= lane_write_t'{
            slot: slot_expected,
            index: staged_r.index,
            layer: staged_r.layer,
            pos: staged_r.pos,
            first: staged_r.first,
            last: staged_r.last
        };
      end else if (track_write) begin
        track_r <= 1'b0;
      end
    end
  end

  // checks
  logic issue_reads_edge;
  logic read_in_decode_is_issue;
  logic read_not_in_flight;
  logic read_write_apart;
  logic pop_in_order;
  logic write_in_order;
  logic write_after_pop;
  logic nothing_extra;
  logic slot_round_robin;
  logic issue_in_order;

  assign issue_reads_edge = !issue || (app_read && app_read_col == staged_r.col);
  assign read_in_decode_is_issue = !app_read || issue || stopped_r || graph_stop;
  assign read_not_in_flight = !(issue && track_r && staged_r.col == track_col_r);
  assign read_write_apart = !(app_read && app_write && app_read_col == app_write_col);
  assign issue_in_order = !issue || lane_issue.index == issued_r;
  assign pop_in_order = !pop || (lane_write.index == popped_r
      && (!track_pop || lane_write == track_write_r));
  assign write_in_order = !track_write || app_write_col == track_col_r;
  assign write_after_pop = !decode_write || pop_pipe_r[WRITE_TO_APP-1];
  assign nothing_extra = (!pop || open_pops_r != '0) && (!decode_write || open_writes_r != '0);
  assign slot_round_robin = !issue || lane_issue.slot == slot_expected;

  // contract of the other units
  logic start_legal;
  logic load_legal;
  logic edge_legal;

  assign start_legal = !i_dec_start || (!busy_r && i_dec_cfg.iter_max != '0
      && i_dec_cfg.info_cols != '0 && int'(i_dec_cfg.info_cols) <= INFO_COLS_MAX
      && int'(i_dec_cfg.layers) >= ITER_LAYERS_MIN
      && i_dec_cfg.z != '0 && int'(i_dec_cfg.z) <= LANES);
  assign load_legal = !i_load_valid || (!busy_r && !i_dec_start);
  assign edge_legal = (!edge_wait_r || (i_edge_valid && i_edge == edge_held_r))
      && (!i_edge_valid || (graph_run_r
      && int'(i_edge.col) < COLS && i_edge.shift < z_r
      && i_edge.index == accepted_r && i_edge.layer == layer_r
      && i_edge.pos == POS_W'(degree_r)
      && i_edge.first == !in_layer_r
      && (int'(degree_r) < DEGREE_MAX - 1 || i_edge.last)
      && (!i_edge.iter_last || (i_edge.last && int'(iter_layers_r) >= ITER_LAYERS_MIN - 1))));

`ifdef FORMAL
  // the solver starts every trace in reset from this initial value
  /* verilator lint_off PROCASSINIT */
  logic init_r = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // decode start, loads and the edge stream as the graph unit delivers them
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume (start_legal);
    assume (load_legal);
    assume (edge_legal);
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      assert (issue_reads_edge);
      assert (read_in_decode_is_issue);
      assert (read_not_in_flight);
      assert (read_write_apart);
      assert (open_layers_r <= 3'(SLOTS));
      assert (pop_in_order);
      assert (write_in_order);
      assert (write_after_pop);
      assert (nothing_extra);
      assert (slot_round_robin);
      assert (issue_in_order);
    end
  end

  // reach three layers in flight, a fourth held back, a followed edge written back, and a
  // scoreboard stall
  logic tracked_written_r;

  always_ff @(posedge i_clk) begin
    tracked_written_r <= i_rst_n && track_write;
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      cover (open_layers_r == 3'(SLOTS));
      cover (u_core.stage_valid_r && u_core.decoding && staged_r.first
          && open_layers_r == 3'(SLOTS));
      cover (tracked_written_r);
      cover (u_core.stage_valid_r && u_core.decoding && u_core.marked_r[staged_r.col]);
    end
  end
`else
  m_start_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) start_legal);
  m_load_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) load_legal);
  m_edge_legal :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) edge_legal);

  a_issue_reads_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_reads_edge);
  a_read_in_decode_is_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_in_decode_is_issue);
  a_read_not_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_not_in_flight);
  a_read_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_write_apart);
  a_layers_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_layers_r <= 3'(SLOTS));
  a_pop_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_in_order);
  a_write_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_in_order);
  a_write_after_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_after_pop);
  a_nothing_extra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) nothing_extra);
  a_slot_round_robin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_round_robin);
  a_issue_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_in_order);
`endif

endmodule
