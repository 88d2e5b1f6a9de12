module sop_scu
  import sop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_dec_start,
    input logic [  BUF_W-1:0] i_dec_buf,
    input logic [N_LOG_W-1:0] i_dec_n_log,
    input logic               i_abort,

    output logic                   o_chan_rd_en,
    output logic [      BUF_W-1:0] o_chan_rd_buf,
    output logic [CHAN_ADDR_W-1:0] o_chan_rd_addr,
    input  logic [     WORD_W-1:0] i_chan_rd_data_lo,
    input  logic [     WORD_W-1:0] i_chan_rd_data_hi,

    input  logic       i_leaf_type_valid,
    input  leaf_type_t i_leaf_type,
    output logic       o_leaf_type_pop,

    input  row_ptr_t               i_row_ptr,
    output logic                   o_ptr_set_valid,
    output logic     [N_LOG_W-1:0] o_ptr_set_level,
    input  logic     [      L-1:0] i_live,

    output logic       o_leaf_valid,
    output llr_vec_t   o_leaf_llr,
    output leaf_type_t o_leaf_type,

    input logic         i_surv_valid,
    input logic [L-1:0] i_surv_bit,

    output logic o_tree_done
);

  localparam int WORD_BITS = 3;
  localparam int FIRST_BANK_LEVEL = 4;
  localparam int SMALL_LEVEL_WORD = 32;
  localparam int LAST_BUBBLE_LEVEL = 5;
  localparam int TAIL_W = 2;
  localparam int PSUM_LEVELS = N_LOG_MAX - 1;
  // a frozen or crc last leaf at issue cycle t ends the tree at t + 4
  localparam logic [TAIL_W-1:0] TAIL_CYCLES = 2'd2;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_RUN,
    ST_SURV,
    ST_TAIL,
    ST_TAIL_SURV
  } state_e;

  typedef logic [LANES-1:0][LLR_W-1:0] word_t;

  // issue stage
  state_e state_r;
  state_e state_nxt;
  logic [N_LOG_W-1:0] n_log_r;
  logic [N_LOG_W-1:0] n_log_nxt;
  logic [BUF_W-1:0] buf_r;
  logic [BUF_W-1:0] buf_nxt;
  logic [N_LOG_W-1:0] level_r;
  logic [N_LOG_W-1:0] level_nxt;
  logic g_op_r;
  logic g_op_nxt;
  logic [CHAN_ADDR_W-1:0] word_r;
  logic [CHAN_ADDR_W-1:0] word_nxt;
  logic [LEAF_W-1:0] leaf_r;
  logic [LEAF_W-1:0] leaf_nxt;
  logic hold_r;
  logic hold_nxt;
  logic [TAIL_W-1:0] tail_r;
  logic [TAIL_W-1:0] tail_nxt;

  logic issue;
  logic op_end;
  logic leaf_op;
  logic last_leaf;
  logic [CHAN_ADDR_W-1:0] last_word;
  logic [LEAF_W-1:0] next_leaf;
  logic [N_LOG_W-1:0] next_g_level;
  logic [N_LOG_W-1:0] dest_level;
  logic [BANK_ADDR_W-1:0] rd_addr;
  logic [BANK_ADDR_W-1:0] wr_addr;
  logic wr_hi;

  // compute stage
  logic cmp_valid_r;
  logic cmp_valid_nxt;
  logic [N_LOG_W-1:0] cmp_level_r;
  logic cmp_g_op_r;
  logic [CHAN_ADDR_W-1:0] cmp_word_r;
  logic cmp_chan_r;
  logic cmp_leaf_r;
  leaf_type_t cmp_type_r;
  logic cmp_wr_hi_r;
  logic [BANK_ADDR_W-1:0] cmp_wr_addr_r;

  logic [L-1:0] u_last_r;
  logic [L-1:0] u_last_nxt;
  logic [L-1:0][WORD_W-1:0] src_lo;
  logic [L-1:0][WORD_W-1:0] src_hi;
  logic [L-1:0][LANES-1:0] beta;
  word_t pe_out[L];
  logic [L-1:0][WORD_W-1:0] wr_data;
  logic [N_LOG_W-1:0] cmp_dest_level;
  logic [L-1:0][L-1:0] llr_sel;
  logic [L-1:0][PSUM_LEVELS-1:0][L-1:0] psum_sel;

  // leaf stage
  logic leaf_valid_r;
  logic leaf_valid_nxt;
  llr_vec_t leaf_llr_r;
  leaf_type_t leaf_type_r;
  llr_vec_t leaf_twos;
  logic tree_done_r;
  logic tree_done_nxt;

  function automatic logic [N_LOG_W-1:0] trailing_zeros(logic [LEAF_W-1:0] value);
    logic [N_LOG_W-1:0] count;
    count = N_LOG_W'(LEAF_W);
    for (int b = LEAF_W - 1; b >= 0; b--) begin
      if (value[b]) begin
        count = N_LOG_W'(b);
      end
    end
    return count;
  endfunction

  // a level half starts at word 2^(level-4), or is word 32 + level below 4, so a word index is ored in
  function automatic logic [BANK_ADDR_W-1:0] bank_base(logic [N_LOG_W-1:0] level);
    if (level < N_LOG_W'(FIRST_BANK_LEVEL)) begin
      return BANK_ADDR_W'(SMALL_LEVEL_WORD) | BANK_ADDR_W'(level);
    end
    return BANK_ADDR_W'(1 << (int'(level) - FIRST_BANK_LEVEL));
  endfunction

  // ripple increment, because the flow maps a negation to a prefix tree
  function automatic logic [LLR_W-1:0] to_twos_complement(logic [LLR_W-1:0] value);
    logic [LLR_W-1:0] flipped;
    logic [LLR_W-1:0] result;
    logic carry;
    flipped = {1'b0, value[LLR_W-2:0]} ^ {LLR_W{value[LLR_W-1]}};
    carry   = value[LLR_W-1];
    for (int i = 0; i < LLR_W; i++) begin
      result[i] = flipped[i] ^ carry;
      carry = flipped[i] & carry;
    end
    return result;
  endfunction

  // issue decode
  always_comb begin
    if (level_r <= N_LOG_W'(FIRST_BANK_LEVEL)) begin
      last_word = '0;
    end else begin
      last_word = CHAN_ADDR_W'((1 << (int'(level_r) - FIRST_BANK_LEVEL)) - 1);
    end
  end

  assign leaf_op = (level_r == N_LOG_W'(1));
  assign op_end = (word_r == last_word);
  assign next_leaf = leaf_r + LEAF_W'(1);
  assign last_leaf = (next_leaf == LEAF_W'(1 << n_log_r));
  assign next_g_level = trailing_zeros(next_leaf) + N_LOG_W'(1);
  assign dest_level = level_r - N_LOG_W'(1);

  always_comb begin
    issue = 1'b0;
    if (state_r == ST_RUN && !hold_r) begin
      issue = 1'b1;
    end
    if (state_r == ST_SURV && i_surv_valid) begin
      issue = 1'b1;
    end
    if (leaf_op && !i_leaf_type_valid) begin
      issue = 1'b0;
    end
    if (i_abort) begin
      issue = 1'b0;
    end
  end

  // bank addresses
  assign rd_addr = bank_base(level_r) | BANK_ADDR_W'(word_r);

  always_comb begin
    wr_hi   = 1'b0;
    wr_addr = bank_base(dest_level);
    if (dest_level >= N_LOG_W'(FIRST_BANK_LEVEL)) begin
      wr_hi = word_r[WORD_BITS'(dest_level-N_LOG_W'(FIRST_BANK_LEVEL))];
      wr_addr = bank_base(dest_level) |
          (BANK_ADDR_W'(word_r) & (bank_base(dest_level) - BANK_ADDR_W'(1)));
    end
  end

  // schedule walk
  always_comb begin
    state_nxt = state_r;
    n_log_nxt = n_log_r;
    buf_nxt = buf_r;
    level_nxt = level_r;
    g_op_nxt = g_op_r;
    word_nxt = word_r;
    leaf_nxt = leaf_r;
    hold_nxt = 1'b0;
    tail_nxt = tail_r;
    tree_done_nxt = 1'b0;

    if (state_r == ST_SURV && i_surv_valid) begin
      state_nxt = ST_RUN;
    end

    if (issue && !op_end) begin
      word_nxt = word_r + CHAN_ADDR_W'(1);
    end else if (issue && !leaf_op) begin
      level_nxt = dest_level;
      g_op_nxt  = 1'b0;
      word_nxt  = '0;
      // the next op would read the last written word at its write edge
      hold_nxt  = (level_r <= N_LOG_W'(LAST_BUBBLE_LEVEL));
    end else if (issue) begin
      level_nxt = next_g_level;
      g_op_nxt  = 1'b1;
      word_nxt  = '0;
      leaf_nxt  = next_leaf;
      unique case (i_leaf_type.kind)
        LEAF_PAYLOAD: state_nxt = last_leaf ? ST_TAIL_SURV : ST_SURV;
        LEAF_CRC: begin
          // one idle cycle lets the kill of this leaf reach the live mask before the next leaf
          state_nxt = last_leaf ? ST_TAIL : ST_RUN;
          hold_nxt  = 1'b1;
        end
        default: state_nxt = last_leaf ? ST_TAIL : ST_RUN;
      endcase
      tail_nxt = TAIL_CYCLES;
    end

    if (state_r == ST_TAIL) begin
      tail_nxt = tail_r - TAIL_W'(1);
      if (tail_r == '0) begin
        state_nxt = ST_IDLE;
        tree_done_nxt = 1'b1;
      end
    end
    if (state_r == ST_TAIL_SURV && i_surv_valid) begin
      state_nxt = ST_IDLE;
      tree_done_nxt = 1'b1;
    end

    if (i_abort) begin
      state_nxt = ST_IDLE;
      tree_done_nxt = 1'b0;
    end

    if (i_dec_start) begin
      state_nxt = ST_RUN;
      n_log_nxt = i_dec_n_log;
      buf_nxt = i_dec_buf;
      level_nxt = i_dec_n_log;
      g_op_nxt = 1'b0;
      word_nxt = '0;
      leaf_nxt = '0;
      hold_nxt = 1'b0;
      tree_done_nxt = 1'b0;
    end
  end

  assign cmp_valid_nxt = issue && !i_dec_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      n_log_r <= N_LOG_W'(N_LOG_MIN);
      buf_r <= '0;
      level_r <= '0;
      g_op_r <= 1'b0;
      word_r <= '0;
      leaf_r <= '0;
      hold_r <= 1'b0;
      tail_r <= '0;
      cmp_valid_r <= 1'b0;
      leaf_valid_r <= 1'b0;
      tree_done_r <= 1'b0;
      u_last_r <= '0;
    end else begin
      state_r <= state_nxt;
      n_log_r <= n_log_nxt;
      buf_r <= buf_nxt;
      level_r <= level_nxt;
      g_op_r <= g_op_nxt;
      word_r <= word_nxt;
      leaf_r <= leaf_nxt;
      hold_r <= hold_nxt;
      tail_r <= tail_nxt;
      cmp_valid_r <= cmp_valid_nxt;
      leaf_valid_r <= leaf_valid_nxt;
      tree_done_r <= tree_done_nxt;
      u_last_r <= u_last_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      cmp_level_r <= level_r;
      cmp_g_op_r <= g_op_r;
      cmp_word_r <= word_r;
      cmp_chan_r <= (level_r == n_log_r);
      cmp_leaf_r <= leaf_op;
      cmp_type_r <= i_leaf_type;
      cmp_wr_hi_r <= wr_hi;
      cmp_wr_addr_r <= wr_addr;
    end
  end

  // channel and bank reads
  assign o_chan_rd_en = issue && (level_r == n_log_r);
  assign o_chan_rd_buf = buf_r;
  assign o_chan_rd_addr = word_r;
  assign o_leaf_type_pop = issue && leaf_op;

  // one-hot row selects, the channel level takes row 0
  always_comb begin
    for (int l = 0; l < L; l++) begin
      for (int r = 0; r < L; r++) begin
        llr_sel[l][r] = cmp_chan_r ? (r == 0) : (i_row_ptr[l][cmp_level_r] == SLOT_W'(r));
        for (int j = 0; j < PSUM_LEVELS; j++) begin
          psum_sel[l][j][r] = (i_row_ptr[l][j] == SLOT_W'(r));
        end
      end
    end
  end

  sop_scu_llrmem u_llrmem (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_rd_en   (issue && level_r != n_log_r),
      .i_rd_addr (rd_addr),
      .i_src_chan(cmp_chan_r),
      .i_chan_lo (i_chan_rd_data_lo),
      .i_chan_hi (i_chan_rd_data_hi),
      .i_row_sel (llr_sel),
      .o_src_lo  (src_lo),
      .o_src_hi  (src_hi),
      .i_wr_en   (cmp_valid_r),
      .i_wr_level(cmp_dest_level),
      .i_wr_hi   (cmp_wr_hi_r),
      .i_wr_addr (cmp_wr_addr_r),
      .i_wr_data (wr_data)
  );

  assign cmp_dest_level = cmp_level_r - N_LOG_W'(1);

  sop_scu_psum u_psum (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (cmp_valid_r && cmp_g_op_r),
      .i_level   (cmp_dest_level),
      .i_word    (cmp_word_r),
      .i_row_sel (psum_sel),
      .i_u_last  (u_last_r),
      .i_rd_en   (issue && g_op_r),
      .i_rd_level(dest_level),
      .i_rd_word (word_r[CHAN_ADDR_W-2:0]),
      .o_beta    (beta)
  );

  // f/g elements, eight per slot
  for (genvar l = 0; l < L; l++) begin : g_slot
    sop_scu_pe u_pe (
        .i_a  (src_lo[l]),
        .i_b  (src_hi[l]),
        .i_g  (cmp_g_op_r),
        .i_u  (beta[l]),
        .o_llr(pe_out[l])
    );

    assign wr_data[l] = pe_out[l];
  end

  // pointers of the written level become self before anything reads it
  assign o_ptr_set_valid = cmp_valid_r && (cmp_word_r == '0);
  assign o_ptr_set_level = cmp_dest_level;

  // leaf events and last leaf bits, a negative zero leaves as zero
  always_comb begin
    for (int l = 0; l < L; l++) begin
      leaf_twos[l] = to_twos_complement(pe_out[l][0]);
    end
  end

  assign leaf_valid_nxt = cmp_valid_r && cmp_leaf_r && !i_abort;

  always_ff @(posedge i_clk) begin
    if (cmp_valid_r && cmp_leaf_r) begin
      for (int l = 0; l < L; l++) begin
        leaf_llr_r[l] <= leaf_twos[l];
      end
      leaf_type_r <= cmp_type_r;
    end
  end

  always_comb begin
    u_last_nxt = u_last_r;
    if (cmp_valid_r && cmp_leaf_r) begin
      for (int l = 0; l < L; l++) begin
        u_last_nxt[l] = (cmp_type_r.kind != LEAF_FROZEN) && leaf_twos[l][LLR_W-1];
      end
    end
    if (i_surv_valid) begin
      u_last_nxt = i_surv_bit;
    end
    if (i_dec_start) begin
      u_last_nxt = '0;
    end
  end

  assign o_leaf_valid = leaf_valid_r;
  assign o_leaf_llr   = leaf_llr_r;
  assign o_leaf_type  = leaf_type_r;
  assign o_tree_done  = tree_done_r;

`ifndef SYNTHESIS
  // a row written in the previous cycle is read by no other live slot from then on
  for (genvar a = 0; a < L; a++) begin : g_owner
    for (genvar b = 0; b < L; b++) begin : g_reader
      if (a != b) begin : g_other
        a_ownership :
        assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
            cmp_valid_r
        ) && i_live[b] |-> i_row_ptr[b][$past(
            cmp_dest_level
        )] != SLOT_W'(a));
      end
    end
  end

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_leaf_type_pop |-> i_leaf_type_valid);
  a_ptr_set_not_surv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_ptr_set_valid && i_surv_valid));
  a_surv_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_surv_valid |-> state_r == ST_SURV || state_r == ST_TAIL_SURV || i_abort);
  a_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_RUN || state_r == ST_SURV) && !i_dec_start |-> level_r >= N_LOG_W'(1) && level_r <= n_log_r);
  a_n_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_start |-> i_dec_n_log >= N_LOG_W'(N_LOG_MIN) && i_dec_n_log <= N_LOG_W'(N_LOG_MAX));
  a_crc_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_leaf_valid && o_leaf_type.kind == LEAF_CRC |=> !o_leaf_valid);
  a_payload_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_leaf_valid && o_leaf_type.kind == LEAF_PAYLOAD |=> !o_leaf_valid);
  a_done_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_leaf_valid |=> !o_tree_done);
  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_leaf_valid && o_tree_done));

  // walk length against the schedule
  localparam int WALK_W = 12;

  logic walk_r;
  logic [WALK_W-1:0] walk_elapsed_r;
  logic [WALK_W-1:0] walk_leaf_cost_r;
  logic walk_surv_wait_r;
  logic walk_type_wait;
  logic [WALK_W-1:0] walk_budget;
  logic [WALK_W-1:0] walk_exact;

  // A payload leaf costs the survivor latency d plus one, a crc leaf one cycle and the
  // last leaf saves x.
  function automatic logic [WALK_W-1:0] walk_cycles(
      logic [N_LOG_W-1:0] n_log, logic [WALK_W-1:0] leaf_cost, leaf_kind_e last_kind);
    logic [WALK_W-1:0] n_eighth;
    logic [WALK_W-1:0] last_saving;
    n_eighth = WALK_W'(1) << (n_log - N_LOG_W'(3));
    unique case (last_kind)
      LEAF_PAYLOAD: last_saving = WALK_W'(2);
      LEAF_CRC: last_saving = WALK_W'(1);
      default: last_saving = '0;
    endcase
    return n_eighth * WALK_W'(n_log + N_LOG_W'(11)) + WALK_W'(15) * (n_eighth >> 1) + leaf_cost
        + WALK_W'(4) - last_saving;
  endfunction

  // A leaf issue held back by an empty leaf-type stream adds its cycle. The pattern unit
  // never leaves the stream empty in a walk, but the unit testbench does.
  assign walk_type_wait = walk_r && leaf_op && !i_leaf_type_valid
      && (state_r == ST_RUN || state_r == ST_SURV);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r           <= 1'b0;
      walk_elapsed_r   <= '0;
      walk_leaf_cost_r <= '0;
      walk_surv_wait_r <= 1'b0;
    end else begin
      if (walk_r) begin
        walk_elapsed_r <= walk_elapsed_r + WALK_W'(1);
      end
      if ((o_leaf_valid && o_leaf_type.kind != LEAF_FROZEN) || walk_surv_wait_r || walk_type_wait) begin
        walk_leaf_cost_r <= walk_leaf_cost_r + WALK_W'(1);
      end
      walk_surv_wait_r <= (walk_surv_wait_r || (o_leaf_valid && o_leaf_type.kind == LEAF_PAYLOAD))
          && !i_surv_valid;
      if (o_tree_done || i_abort) begin
        walk_r <= 1'b0;
      end
      if (i_dec_start) begin
        walk_r           <= 1'b1;
        walk_elapsed_r   <= WALK_W'(1);
        walk_leaf_cost_r <= '0;
        walk_surv_wait_r <= 1'b0;
      end
    end
  end

  assign walk_budget = walk_cycles(n_log_r, walk_leaf_cost_r, LEAF_FROZEN);
  assign walk_exact  = walk_cycles(n_log_r, walk_leaf_cost_r, o_leaf_type.kind);

  a_walk_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_r |-> walk_elapsed_r <= walk_budget);
  a_walk_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tree_done |-> walk_r && walk_elapsed_r <= walk_exact);
`endif

endmodule
