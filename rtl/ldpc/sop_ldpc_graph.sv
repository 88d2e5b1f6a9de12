module sop_ldpc_graph
  import sop_ldpc_pkg::*;
  import sop_ldpc_tables_pkg::*;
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

  localparam int SHIFT_W = 9;
  localparam int SETS = 8;
  localparam int REST_W = SHIFT_W + 1;
  localparam int ODD_W = 4;
  localparam int J_W = 4;
  localparam int STEPS = 7;
  localparam int QUEUE_DEPTH = 3;
  localparam int QUEUE_PTR_W = 2;
  localparam int QUEUE_COUNT_W = 2;
  localparam int BG2_INDEX_W = $clog2(BG2_EDGES);

  typedef logic [LAYERS_MAX-1:0][POS_W-1:0] last_pos_t;

  // position of the last edge in every row
  function automatic last_pos_t last_positions(input bit bg2);
    last_pos_t table_out;
    table_out = '0;
    for (int row = 0; row < LAYERS_MAX; row++) begin
      if (!bg2 && row < BG1_ROWS) begin
        table_out[row] = POS_W'(int'(BG1_ROW_START[row+1]) - int'(BG1_ROW_START[row]) - 1);
      end else if (bg2 && row < BG2_ROWS) begin
        table_out[row] = POS_W'(int'(BG2_ROW_START[row+1]) - int'(BG2_ROW_START[row]) - 1);
      end
    end
    return table_out;
  endfunction

  localparam last_pos_t BG1_LAST_POS = last_positions(1'b0);
  localparam last_pos_t BG2_LAST_POS = last_positions(1'b1);

  // edge fields that travel with the ROM lookup
  typedef struct packed {
    logic [EDGE_W-1:0]  index;
    logic [LAYER_W-1:0] layer;
    logic [POS_W-1:0]   pos;
    logic               first;
    logic               last;
    logic               iter_last;
  } tag_t;

  // per code block settings
  logic                                   bg2_r;
  logic  [        SET_W-1:0]              set_r;
  logic  [      LAYER_W-1:0]              layers_r;
  logic  [        ODD_W-1:0]              odd_r;
  logic  [          J_W-1:0]              j_r;
  logic  [          Z_W-1:0]              low_mask_r;
  logic  [          Z_W-1:0]              z_r;
  logic  [          Z_W-1:0]              z_lowest;
  logic  [          J_W-1:0]              z_j;

  // sequencer
  logic                                   run_r;
  logic  [       EDGE_W-1:0]              edge_r;
  logic  [      LAYER_W-1:0]              layer_r;
  logic  [        POS_W-1:0]              pos_r;
  logic  [        POS_W-1:0]              last_pos;
  logic                                   seq_last;
  logic                                   seq_iter_last;
  logic                                   issue;

  // lookup stage and modulo
  logic                                   rom_valid_r;
  tag_t                                   rom_tag_r;
  logic  [        COL_W-1:0]              rom_col_r;
  logic  [      SHIFT_W-1:0]              rom_value_r;
  logic  [        COL_W-1:0]              rom_col;
  logic  [        COL_W-1:0]              bg1_col;
  logic  [        COL_W-1:0]              bg2_col;
  logic  [         SETS-1:0][SHIFT_W-1:0] bg1_values;
  logic  [         SETS-1:0][SHIFT_W-1:0] bg2_values;
  logic  [      SHIFT_W-1:0]              rom_value;
  logic  [       REST_W-1:0]              rest;
  logic  [          Z_W-1:0]              shift_mod;

  // output queue
  edge_t [  QUEUE_DEPTH-1:0]              queue_r;
  logic  [  QUEUE_PTR_W-1:0]              wr_ptr_r;
  logic  [  QUEUE_PTR_W-1:0]              rd_ptr_r;
  logic  [QUEUE_COUNT_W-1:0]              count_r;
  logic                                   push;
  logic                                   pop;
  edge_t                                  push_edge;

  // the iteration limit and the readout length are the core's
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   unused_cfg;
  assign unused_cfg = ^{i_cfg.iter_max, i_cfg.info_cols};
  /* verilator lint_on UNUSEDSIGNAL */

  // z = odd * 2^j, the lowest set bit gives j
  assign z_lowest   = i_cfg.z & (~i_cfg.z + 1'b1);

  always_comb begin
    z_j = '0;
    for (int bit_index = 0; bit_index < Z_W; bit_index++) begin
      if (z_lowest[bit_index]) begin
        z_j = J_W'(bit_index);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bg2_r      <= 1'b0;
      set_r      <= '0;
      layers_r   <= '0;
      odd_r      <= '0;
      j_r        <= '0;
      low_mask_r <= '0;
      z_r        <= '0;
    end else if (i_start) begin
      bg2_r      <= i_cfg.bg2;
      set_r      <= i_cfg.set;
      layers_r   <= i_cfg.layers;
      odd_r      <= ODD_W'(i_cfg.z >> z_j);
      j_r        <= z_j;
      low_mask_r <= z_lowest - 1'b1;
      z_r        <= i_cfg.z;
    end
  end

  // layer sequence
  assign last_pos = bg2_r ? BG2_LAST_POS[layer_r] : BG1_LAST_POS[layer_r];
  assign seq_last = (pos_r == last_pos);
  assign seq_iter_last = seq_last && (layer_r == layers_r - 1'b1);

  // a new edge enters only when the queue has room for it and the edge in the lookup stage
  assign issue = run_r && (int'(count_r) + int'(rom_valid_r) < QUEUE_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r   <= 1'b0;
      edge_r  <= '0;
      layer_r <= '0;
      pos_r   <= '0;
    end else if (i_start) begin
      run_r   <= 1'b1;
      edge_r  <= '0;
      layer_r <= '0;
      pos_r   <= '0;
    end else if (i_stop) begin
      run_r <= 1'b0;
    end else if (issue) begin
      edge_r  <= seq_iter_last ? '0 : edge_r + 1'b1;
      layer_r <= seq_iter_last ? '0 : seq_last ? layer_r + 1'b1 : layer_r;
      pos_r   <= seq_last ? '0 : pos_r + 1'b1;
    end
  end

  // base-graph ROM indexed by {set, edge}, written as one table per set so that every ROM that
  // synthesis infers stays below the memory size limit of the flow
  for (genvar set = 0; set < SETS; set++) begin : g_set
    assign bg1_values[set] = (int'(edge_r) < BG1_EDGES) ? BG1_SHIFT[set][edge_r] : '0;
    assign bg2_values[set] = (int'(edge_r) < BG2_EDGES) ? BG2_SHIFT[set][edge_r[BG2_INDEX_W-1:0]] : '0;
  end

  assign bg1_col   = (int'(edge_r) < BG1_EDGES) ? BG1_COL[edge_r] : '0;
  assign bg2_col   = (int'(edge_r) < BG2_EDGES) ? BG2_COL[edge_r[BG2_INDEX_W-1:0]] : '0;
  assign rom_col   = bg2_r ? bg2_col : bg1_col;
  assign rom_value = bg2_r ? bg2_values[set_r] : bg1_values[set_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rom_valid_r <= 1'b0;
    end else begin
      rom_valid_r <= issue && !i_start && !i_stop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      rom_col_r           <= rom_col;
      rom_value_r         <= rom_value;
      rom_tag_r.index     <= edge_r;
      rom_tag_r.layer     <= layer_r;
      rom_tag_r.pos       <= pos_r;
      rom_tag_r.first     <= (pos_r == '0);
      rom_tag_r.last      <= seq_last;
      rom_tag_r.iter_last <= seq_iter_last;
    end
  end

  // value mod z = (((value >> j) mod odd) << j) | (value & (2^j - 1)). Every shift value
  // of a set is below the set's largest Z = odd * 2^7, so seven restoring steps reduce
  // value >> j below odd.
  always_comb begin
    rest = REST_W'(rom_value_r >> j_r);
    for (int step = STEPS - 1; step >= 0; step--) begin
      if (rest >= (REST_W'(odd_r) << step)) begin
        rest = rest - (REST_W'(odd_r) << step);
      end
    end
  end

  assign shift_mod = Z_W'(rest << j_r) | (Z_W'(rom_value_r) & low_mask_r);

  assign push_edge.col = rom_col_r;
  assign push_edge.shift = shift_mod;
  assign push_edge.index = rom_tag_r.index;
  assign push_edge.layer = rom_tag_r.layer;
  assign push_edge.pos = rom_tag_r.pos;
  assign push_edge.first = rom_tag_r.first;
  assign push_edge.last = rom_tag_r.last;
  assign push_edge.iter_last = rom_tag_r.iter_last;

  // output queue, emptied by a stop or a new start
  assign push = rom_valid_r && !i_start && !i_stop;
  assign pop = o_edge_valid && i_edge_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_stop) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= (wr_ptr_r == QUEUE_PTR_W'(QUEUE_DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= (rd_ptr_r == QUEUE_PTR_W'(QUEUE_DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
      end
      count_r <= count_r + QUEUE_COUNT_W'(push) - QUEUE_COUNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      queue_r[wr_ptr_r] <= push_edge;
    end
  end

  assign o_edge_valid = (count_r != '0);
  assign o_edge = queue_r[rd_ptr_r];

`ifndef SYNTHESIS
  a_edge_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_edge_valid && !i_edge_ready && !i_stop && !i_start |=> o_edge_valid && $stable(
      o_edge
  ));
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(count_r) + int'(rom_valid_r) <= QUEUE_DEPTH);
  a_quiet_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stop && !i_start |=> !o_edge_valid);
  a_shift_below_z :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_edge_valid |-> o_edge.shift < z_r);
  a_col_in_graph :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_edge_valid |-> int'(o_edge.col) < COLS);
  a_layer_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_edge_valid |-> o_edge.layer < layers_r);
  a_edge_in_graph :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_r |-> int'(edge_r) < (bg2_r ? BG2_EDGES : BG1_EDGES));
  a_layers_in_graph :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_r |-> layers_r != '0 && int'(layers_r) <= (bg2_r ? BG2_ROWS : BG1_ROWS));
  a_idle_after_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> !o_edge_valid);
`endif

endmodule
