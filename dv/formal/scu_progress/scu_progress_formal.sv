module scu_progress_formal
  import sop_pkg::*;
#(
    parameter int N_LOG = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_start,
    input logic                    i_type_early,
    input leaf_type_t              i_next_type,
    input logic                    i_surv_go,
    input logic       [     L-1:0] i_surv_bit,
    input logic                    i_stop,
    input logic       [     L-1:0] i_live,
    input row_ptr_t                i_row_ptr,
    input logic       [WORD_W-1:0] i_chan_rd_data_lo,
    input logic       [WORD_W-1:0] i_chan_rd_data_hi
);

  localparam int N = 1 << N_LOG;
  localparam int TYPE_DEADLINE = 4;
  localparam int SURV_LATENCY_MAX = 3;
  localparam int CYCLE_W = 12;
  localparam int LEAF_CNT_W = N_LOG + 1;
  localparam int WAIT_W = 2;

  // Cycles from dec_start to tree_done. payload_cost is the sum of d + 1 over the
  // payload leaves, d being each survivor latency.
  function automatic logic [CYCLE_W-1:0] walk_cycles(
      logic [CYCLE_W-1:0] payload_cost, logic [CYCLE_W-1:0] crc_leaves, leaf_kind_e last_kind);
    logic [CYCLE_W-1:0] last_saving;
    unique case (last_kind)
      LEAF_PAYLOAD: last_saving = CYCLE_W'(2);
      LEAF_CRC: last_saving = CYCLE_W'(1);
      default: last_saving = '0;
    endcase
    return CYCLE_W'((N / 8) * (N_LOG + 11) + 15 * N / 16) + payload_cost + crc_leaves
        + CYCLE_W'(4) - last_saving;
  endfunction

  // decode unit outputs that play no part in the walk length
  /* verilator lint_off UNUSEDSIGNAL */
  logic chan_rd_en;
  logic [BUF_W-1:0] chan_rd_buf;
  logic [CHAN_ADDR_W-1:0] chan_rd_addr;
  logic ptr_set_valid;
  logic [N_LOG_W-1:0] ptr_set_level;
  llr_vec_t leaf_llr;
  /* verilator lint_on UNUSEDSIGNAL */

  logic dec_start;
  logic leaf_type_valid;
  logic leaf_type_pop;
  logic leaf_valid;
  leaf_type_t leaf_type;
  logic surv_valid;
  logic abort;
  logic tree_done;

  // walk and its cost so far
  logic walking_r;
  logic stopped_r;
  logic [CYCLE_W-1:0] elapsed_r;
  logic [CYCLE_W-1:0] payload_cost_r;
  logic [CYCLE_W-1:0] crc_leaves_r;
  logic [CYCLE_W-1:0] budget;
  logic [CYCLE_W-1:0] exact;

  // leaf-type stream, survivors and early stop
  leaf_type_t type_head_r;
  logic type_on_r;
  logic [LEAF_CNT_W-1:0] pops_r;
  logic [WAIT_W-1:0] surv_wait_r;
  logic crc_leaf_r;

  sop_scu u_scu (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dec_start      (dec_start),
      .i_dec_buf        ('0),
      .i_dec_n_log      (N_LOG_W'(N_LOG)),
      .i_abort          (abort),
      .o_chan_rd_en     (chan_rd_en),
      .o_chan_rd_buf    (chan_rd_buf),
      .o_chan_rd_addr   (chan_rd_addr),
      .i_chan_rd_data_lo(i_chan_rd_data_lo),
      .i_chan_rd_data_hi(i_chan_rd_data_hi),
      .i_leaf_type_valid(leaf_type_valid),
      .i_leaf_type      (type_head_r),
      .o_leaf_type_pop  (leaf_type_pop),
      .i_row_ptr        (i_row_ptr),
      .o_ptr_set_valid  (ptr_set_valid),
      .o_ptr_set_level  (ptr_set_level),
      .i_live           (i_live),
      .o_leaf_valid     (leaf_valid),
      .o_leaf_llr       (leaf_llr),
      .o_leaf_type      (leaf_type),
      .i_surv_valid     (surv_valid),
      .i_surv_bit       (i_surv_bit),
      .o_tree_done      (tree_done)
  );

  // decode start, leaf types within the deadline, survivors within the latency
  assign dec_start = i_start && !walking_r;
  assign leaf_type_valid = walking_r && pops_r != LEAF_CNT_W'(N)
      && (type_on_r || elapsed_r >= CYCLE_W'(TYPE_DEADLINE));
  assign surv_valid = surv_wait_r != '0 && (i_surv_go || surv_wait_r == WAIT_W'(SURV_LATENCY_MAX));
  assign abort = crc_leaf_r && i_stop;

  assign budget = walk_cycles(payload_cost_r, crc_leaves_r, LEAF_FROZEN);
  assign exact = walk_cycles(payload_cost_r, crc_leaves_r, leaf_type.kind);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walking_r      <= 1'b0;
      stopped_r      <= 1'b0;
      elapsed_r      <= '0;
      payload_cost_r <= '0;
      crc_leaves_r   <= '0;
      type_on_r      <= 1'b0;
      pops_r         <= '0;
      surv_wait_r    <= '0;
      crc_leaf_r     <= 1'b0;
    end else begin
      crc_leaf_r <= leaf_valid && leaf_type.kind == LEAF_CRC;
      if (leaf_type_pop) begin
        pops_r <= pops_r + LEAF_CNT_W'(1);
      end
      if (i_type_early) begin
        type_on_r <= 1'b1;
      end
      if (walking_r) begin
        elapsed_r <= elapsed_r + CYCLE_W'(1);
      end

      // a payload leaf costs its survivor latency plus one, a crc leaf one cycle
      if (leaf_valid && leaf_type.kind == LEAF_PAYLOAD) begin
        surv_wait_r <= WAIT_W'(1);
        payload_cost_r <= payload_cost_r + CYCLE_W'(1);
      end
      if (surv_wait_r != '0) begin
        surv_wait_r <= surv_valid ? '0 : surv_wait_r + WAIT_W'(1);
        payload_cost_r <= payload_cost_r + CYCLE_W'(1);
      end
      if (leaf_valid && leaf_type.kind == LEAF_CRC) begin
        crc_leaves_r <= crc_leaves_r + CYCLE_W'(1);
      end

      if (tree_done || abort) begin
        walking_r <= 1'b0;
      end
      if (abort) begin
        stopped_r <= 1'b1;
      end
      if (dec_start) begin
        walking_r      <= 1'b1;
        stopped_r      <= 1'b0;
        elapsed_r      <= CYCLE_W'(1);
        payload_cost_r <= '0;
        crc_leaves_r   <= '0;
        type_on_r      <= i_type_early;
        pops_r         <= '0;
        surv_wait_r    <= '0;
      end
    end
  end

  // the head of the stream changes only when it is popped
  always_ff @(posedge i_clk) begin
    if (dec_start || leaf_type_pop) begin
      type_head_r <= i_next_type;
    end
  end

  // Schedule invariant for the induction. It names the issue-stage registers of sop_scu
  // and counts the op words and bubbles issued before the current position, so it must
  // follow any change to the walk order, the word count of a level or the bubbles. Every
  // op at levels 2 to 5 is followed by one bubble, the one before the f op below it.
  localparam int FIRST_BUBBLE_LEVEL = 2;
  localparam int LAST_BUBBLE_LEVEL = 5;
  localparam logic [2:0] SCU_IDLE = 3'd0;
  localparam logic [2:0] SCU_RUN = 3'd1;
  localparam logic [2:0] SCU_SURV = 3'd2;
  localparam logic [2:0] SCU_TAIL = 3'd3;
  localparam logic [2:0] SCU_TAIL_SURV = 3'd4;

  function automatic int level_words(int level);
    return (level <= 4) ? 1 : (1 << (level - 4));
  endfunction

  // highest level of the descent to a leaf
  function automatic int descent_top(int leaf);
    int top;
    top = N_LOG;
    for (int b = N_LOG; b >= 0; b--) begin
      if (leaf[b]) begin
        top = b + 1;
      end
    end
    return top;
  endfunction

  // ops at a level issued before the current position, the op in progress excluded
  function automatic int ops_before(int level, int leaf, int current_level);
    int ops;
    ops = (leaf + (1 << (level - 1)) - 1) >> (level - 1);
    if (level > current_level && level <= descent_top(leaf)) begin
      ops++;
    end
    return ops;
  endfunction

  logic [2:0] scu_state;
  logic position_ok;
  int reserved_cost;
  logic [CYCLE_W-1:0] scheduled;
  logic walk_in_tree;
  logic walk_in_tail;
  logic bubble_now;
  logic costly_leaf;
  logic stall_lag;

  assign scu_state = u_scu.state_r;
  assign walk_in_tree = scu_state == SCU_RUN || scu_state == SCU_SURV;
  assign walk_in_tail = scu_state == SCU_TAIL || scu_state == SCU_TAIL_SURV;
  assign bubble_now = u_scu.hold_r && !u_scu.g_op_r;
  // what the payload leaf in progress may still cost
  assign reserved_cost = (scu_state == SCU_SURV || scu_state == SCU_TAIL_SURV) ?
      SURV_LATENCY_MAX + 1 - int'(surv_wait_r) : 0;
  assign costly_leaf = leaf_valid && (leaf_type.kind == LEAF_PAYLOAD || leaf_type.kind == LEAF_CRC);
  assign stall_lag = costly_leaf || surv_wait_r != '0;

  always_comb begin
    int leaf;
    int level;
    int top;
    leaf = int'(u_scu.leaf_r);
    level = int'(u_scu.level_r);
    top = descent_top(leaf);
    position_ok = leaf < N && level >= 1 && level <= top &&
        int'(u_scu.word_r) < level_words(level) && u_scu.g_op_r == (leaf != 0 && level == top);
  end

  always_comb begin
    int words;
    int bubbles;
    words   = int'(u_scu.word_r);
    bubbles = 0;
    for (int level = 1; level <= N_LOG; level++) begin
      words += level_words(level) * ops_before(level, int'(u_scu.leaf_r), int'(u_scu.level_r));
      if (level >= FIRST_BUBBLE_LEVEL && level <= LAST_BUBBLE_LEVEL) begin
        bubbles += ops_before(level, int'(u_scu.leaf_r), int'(u_scu.level_r));
      end
    end
    scheduled = CYCLE_W'(1 + words + bubbles) + payload_cost_r + crc_leaves_r;
  end

`ifdef FORMAL
  // the solver starts every trace in reset from this initial value
  /* verilator lint_off PROCASSINIT */
  logic init_r = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume (i_next_type.kind != 2'd3);
  end

  always_comb begin
    if (!init_r) begin
      if (walking_r) begin
        assert (elapsed_r <= budget);
      end
      if (tree_done) begin
        assert (walking_r);
        assert (elapsed_r <= exact);
      end
      if (stopped_r) begin
        assert (!leaf_valid && !tree_done && !walking_r);
      end
      if (walking_r) begin
        assert (walk_in_tree || walk_in_tail || tree_done);
        assert (pops_r == LEAF_CNT_W'(u_scu.leaf_r));
        assert (u_scu.n_log_r == N_LOG_W'(N_LOG));
      end else begin
        assert (scu_state == SCU_IDLE && !u_scu.tree_done_r && !u_scu.leaf_valid_r);
      end
      if (walking_r) begin
        assert (int'(payload_cost_r) + int'(crc_leaves_r) + reserved_cost
            <= (SURV_LATENCY_MAX + 1) * int'(pops_r));
      end
      if (walking_r && walk_in_tree) begin
        assert (position_ok);
        assert (elapsed_r == scheduled - CYCLE_W'(bubble_now) + CYCLE_W'(stall_lag));
      end
      if (walking_r && walk_in_tail) begin
        assert (u_scu.leaf_r == LEAF_W'(N) && u_scu.level_r == N_LOG_W'(N_LOG + 1));
      end
      if (walking_r && scu_state == SCU_TAIL_SURV) begin
        assert (elapsed_r == scheduled + CYCLE_W'(stall_lag));
      end
      if (walking_r && scu_state == SCU_TAIL) begin
        assert (elapsed_r == scheduled + CYCLE_W'(2) - CYCLE_W'(u_scu.tail_r)
            - CYCLE_W'(u_scu.tail_r == '0 && leaf_type.kind == LEAF_CRC));
      end
    end
  end

  always_comb begin
    if (!init_r) begin
      cover (tree_done && elapsed_r == exact);
    end
  end
`endif

endmodule
