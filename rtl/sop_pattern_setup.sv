module sop_pattern_setup
  import sop_pkg::*;
  import sop_pattern_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_cmd_valid,
    output logic             o_cmd_ready,
    input  logic [BUF_W-1:0] i_cmd_buf,
    input  job_t             i_cmd_job,

    output logic                        o_done,
    output logic            [BUF_W-1:0] o_done_buf,
    output pattern_params_t             o_params,

    output logic                 o_wr_en,
    output logic [PI_ADDR_W-1:0] o_wr_addr,
    output logic [   WORD_W-1:0] o_wr_data
);

  localparam int ARITH_W = 14;
  localparam int COUNT_W = 4;
  localparam int TABLE_IDX_W = 8;
  localparam int WINDOW = 2 * GROUP;

  typedef logic [GROUP-1:0][PI_W-1:0] pi_group_t;

  // command and job
  setup_state_e                              state_r;
  setup_state_e                              state_nxt;
  logic                                      ready_r;
  logic                                      done_r;
  logic                                      done_nxt;
  logic                                      accept;
  logic                                      job_clk;
  logic         [    BUF_W-1:0]              buf_r;
  logic         [  N_LOG_W-1:0]              n_log_r;
  rm_mode_e                                  mode_r;
  logic         [  BOUND_W-1:0]              e_r;
  logic         [      K_W-1:0]              k_r;

  // eligibility bounds
  logic         [  BOUND_W-1:0]              code_len;
  logic         [  ARITH_W-1:0]              three_n;
  logic         [  ARITH_W-1:0]              nine_n;
  logic         [  BOUND_W-1:0]              extra_high;
  logic         [  BOUND_W-1:0]              extra_low;
  logic                                      bound_clk;
  logic         [  BOUND_W-1:0]              bound;
  logic         [  SHIFT_W-1:0]              shift;
  logic         [  BLOCK_W-1:0]              edge_nblock;
  logic         [   BLOCKS-1:0]              block_full_nxt;
  logic         [   BLOCKS-1:0]              block_full_r;
  logic         [  BLOCK_W-1:0]              edge_block_r;
  logic         [ OFFSET_W-1:0]              edge_offset_r;
  logic                                      edge_keep_high_r;
  logic         [  BOUND_W-1:0]              u_min_r;
  logic         [  BOUND_W-1:0]              u_min_nxt;

  // reliability walk
  logic                                      walk_issue_r;
  logic                                      walk_issue_nxt;
  logic         [   WALK_W-1:0]              walk_idx_r;
  logic         [   WALK_W-1:0]              walk_idx_nxt;
  logic         [    GROUP-1:0][ LEAF_W-1:0] walk_u;
  logic         [    GROUP-1:0]              walk_eligible;
  logic                                      walk_valid_r;
  logic         [   WALK_W-1:0]              walk_group_r;
  logic         [    GROUP-1:0][COUNT_W-1:0] walk_prefix;
  logic         [    GROUP-1:0]              walk_hit;
  logic         [   RANK_W-1:0]              hit_rank;
  logic         [     KC_W-1:0]              remaining_r;
  logic         [     KC_W-1:0]              remaining_nxt;
  logic                                      found_r;
  logic                                      found_nxt;
  logic         [   RANK_W-1:0]              rank_min_r;
  logic         [   RANK_W-1:0]              rank_min_nxt;
  logic                                      walk_done;

  // pi filter
  logic         [     PI_W-1:0]              pi_base_r;
  logic                                      filter_issue_r;
  logic                                      filter_issue_nxt;
  logic         [PI_WORD_W-1:0]              filter_idx_r;
  logic         [PI_WORD_W-1:0]              filter_idx_nxt;
  logic         [    GROUP-1:0]              entry_keep;
  logic         [    GROUP-1:0][   PI_W-1:0] entry_value;
  logic         [    GROUP-1:0][GROUP_W-1:0] entry_slot;
  logic         [  COUNT_W-1:0]              keep_count;
  pi_group_t                                 packed_group;
  logic         [   WINDOW-1:0][   PI_W-1:0] window;
  logic         [  COUNT_W-1:0]              fill_total;
  logic                                      partial_clk;
  pi_group_t                                 partial_r;
  pi_group_t                                 partial_nxt;
  logic         [  COUNT_W-1:0]              fill_r;
  logic         [  COUNT_W-1:0]              fill_nxt;
  logic         [PI_WORD_W-1:0]              word_idx_r;
  logic         [PI_WORD_W-1:0]              word_idx_nxt;
  logic                                      flush;
  logic                                      filter_done;
  logic                                      wr_en;
  pi_group_t                                 wr_group;

  // command state
  assign accept = i_cmd_valid && ready_r;
  assign walk_done = found_r || (!walk_issue_r && !walk_valid_r);
  assign filter_done = !filter_issue_r && fill_r == '0;

  always_comb begin
    state_nxt = state_r;
    done_nxt  = 1'b0;
    case (state_r)
      SETUP_IDLE: if (accept) state_nxt = SETUP_PREP;
      SETUP_PREP: state_nxt = SETUP_RUN;
      SETUP_RUN: begin
        if (walk_done && filter_done) begin
          state_nxt = SETUP_IDLE;
          done_nxt  = 1'b1;
        end
      end
      default: state_nxt = SETUP_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SETUP_IDLE;
      ready_r <= 1'b0;
      done_r  <= 1'b0;
    end else begin
      state_r <= state_nxt;
      ready_r <= state_nxt == SETUP_IDLE;
      done_r  <= done_nxt;
    end
  end

  sop_clock_gate u_job_gate (
      .i_clk    (i_clk),
      .i_en     (accept),
      .i_test_en(1'b0),
      .o_clk    (job_clk)
  );

  always_ff @(posedge job_clk) begin
    buf_r   <= i_cmd_buf;
    n_log_r <= i_cmd_job.n_log;
    mode_r  <= i_cmd_job.mode;
    e_r     <= BOUND_W'(i_cmd_job.e);
    k_r     <= i_cmd_job.k;
  end

  // bounds from n, e and mode
  assign code_len = BOUND_W'(1) << n_log_r;
  assign three_n = (ARITH_W'(code_len) << 1) + ARITH_W'(code_len);
  assign nine_n = (ARITH_W'(code_len) << 3) + ARITH_W'(code_len);
  assign extra_high = BOUND_W'((three_n - (ARITH_W'(e_r) << 1) + ARITH_W'(3)) >> 2);
  assign extra_low = BOUND_W'((nine_n - (ARITH_W'(e_r) << 2) + ARITH_W'(15)) >> 4);

  always_comb begin
    u_min_nxt = '0;
    if (mode_r == RM_PUNCTURING) begin
      if ((ARITH_W'(e_r) << 2) >= three_n) begin
        u_min_nxt = extra_high;
      end else begin
        u_min_nxt = extra_low;
      end
    end
  end

  // blocks wholly above n - e (puncturing) or below e (shortening)
  assign bound = (mode_r == RM_PUNCTURING) ? code_len - e_r : e_r;
  assign shift = SHIFT_W'(n_log_r - N_LOG_W'(N_LOG_MIN));
  assign edge_nblock = BLOCK_W'(bound >> shift);

  always_comb begin
    for (int b = 0; b < BLOCKS; b++) begin
      case (mode_r)
        RM_PUNCTURING: block_full_nxt[b] = SUBBLOCK_INV[b] > edge_nblock;
        RM_SHORTENING: block_full_nxt[b] = SUBBLOCK_INV[b] < edge_nblock;
        default: block_full_nxt[b] = 1'b1;
      endcase
    end
  end

  sop_clock_gate u_bound_gate (
      .i_clk    (i_clk),
      .i_en     (state_r == SETUP_PREP),
      .i_test_en(1'b0),
      .o_clk    (bound_clk)
  );

  always_ff @(posedge bound_clk) begin
    block_full_r     <= block_full_nxt;
    edge_block_r     <= sop_tables_pkg::SUBBLOCK_PERM[edge_nblock];
    edge_offset_r    <= OFFSET_W'(bound) & ~(OFFSET_W'('1) << shift);
    edge_keep_high_r <= mode_r == RM_PUNCTURING;
    u_min_r          <= u_min_nxt;
    pi_base_r        <= PI_W'(KC_MAX - CRC_LEN) - PI_W'(k_r);
  end

  // walk issue, most reliable group first
  always_comb begin
    walk_issue_nxt = walk_issue_r;
    walk_idx_nxt   = walk_idx_r;
    if (state_r == SETUP_PREP) begin
      walk_issue_nxt = 1'b1;
      walk_idx_nxt   = '0;
    end else if (walk_issue_r) begin
      walk_idx_nxt = walk_idx_r + WALK_W'(1);
      if (walk_idx_r == WALK_W'(WALK_STEPS - 1) || found_nxt) begin
        walk_issue_nxt = 1'b0;
      end
    end
  end

  for (genvar i = 0; i < GROUP; i++) begin : g_walk
    assign walk_u[i] = sop_tables_pkg::RELIABILITY[{~walk_idx_r, ~GROUP_W'(i)}];

    sop_pattern_eligible u_eligible (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_valid         (walk_issue_r),
        .i_u             (walk_u[i]),
        .i_n_log         (n_log_r),
        .i_block_full    (block_full_r),
        .i_edge_block    (edge_block_r),
        .i_edge_offset   (edge_offset_r),
        .i_edge_keep_high(edge_keep_high_r),
        .i_u_min         (u_min_r),
        .o_eligible      (walk_eligible[i])
    );
  end

  // count eligible entries up to kc
  always_comb begin
    logic [COUNT_W-1:0] running;
    running  = '0;
    hit_rank = '0;
    for (int i = 0; i < GROUP; i++) begin
      running = running + COUNT_W'(walk_eligible[i]);
      walk_prefix[i] = running;
      walk_hit[i] = walk_eligible[i] && KC_W'(walk_prefix[i]) == remaining_r;
      hit_rank = hit_rank | ({RANK_W{walk_hit[i]}} & {~walk_group_r, ~GROUP_W'(i)});
    end
  end

  always_comb begin
    found_nxt     = found_r;
    remaining_nxt = remaining_r;
    rank_min_nxt  = rank_min_r;
    if (state_r == SETUP_PREP) begin
      found_nxt     = 1'b0;
      remaining_nxt = KC_W'(k_r) + KC_W'(CRC_LEN);
      rank_min_nxt  = '0;
    end else if (walk_valid_r && !found_r) begin
      remaining_nxt = remaining_r - KC_W'(walk_prefix[GROUP-1]);
      if (walk_hit != '0) begin
        found_nxt    = 1'b1;
        rank_min_nxt = hit_rank;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_issue_r <= 1'b0;
      walk_idx_r   <= '0;
      walk_valid_r <= 1'b0;
      remaining_r  <= '0;
      found_r      <= 1'b0;
    end else begin
      walk_issue_r <= walk_issue_nxt;
      walk_idx_r   <= walk_idx_nxt;
      walk_valid_r <= walk_issue_r;
      remaining_r  <= remaining_nxt;
      found_r      <= found_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    walk_group_r <= walk_idx_r;
    rank_min_r   <= rank_min_nxt;
  end

  // filter issue, eight table entries a cycle
  always_comb begin
    filter_issue_nxt = filter_issue_r;
    filter_idx_nxt   = filter_idx_r;
    if (state_r == SETUP_PREP) begin
      filter_issue_nxt = 1'b1;
      filter_idx_nxt   = '0;
    end else if (filter_issue_r) begin
      filter_idx_nxt = filter_idx_r + PI_WORD_W'(1);
      if (filter_idx_r == PI_WORD_W'(PI_WORDS - 1)) begin
        filter_issue_nxt = 1'b0;
      end
    end
  end

  // keep entries at or above 164 - kc, packed in table order
  always_comb begin
    keep_count   = '0;
    packed_group = '0;
    for (int i = 0; i < GROUP; i++) begin
      logic [TABLE_IDX_W-1:0] table_idx;
      logic [PI_W-1:0] entry;
      table_idx = {filter_idx_r, GROUP_W'(i)};
      entry = (int'(table_idx) < KC_MAX) ? sop_tables_pkg::CRC_INTERLEAVER[table_idx] : '0;
      entry_keep[i] = int'(table_idx) < KC_MAX && entry >= pi_base_r;
      entry_value[i] = entry - pi_base_r;
      entry_slot[i] = GROUP_W'(keep_count);
      keep_count = keep_count + COUNT_W'(entry_keep[i]);
    end
    for (int j = 0; j < GROUP; j++) begin
      for (int i = 0; i < GROUP; i++) begin
        if (entry_keep[i] && entry_slot[i] == GROUP_W'(j)) begin
          packed_group[j] = packed_group[j] | entry_value[i];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filter_issue_r <= 1'b0;
      filter_idx_r   <= '0;
      fill_r         <= '0;
      word_idx_r     <= '0;
    end else begin
      filter_issue_r <= filter_issue_nxt;
      filter_idx_r   <= filter_idx_nxt;
      fill_r         <= fill_nxt;
      word_idx_r     <= word_idx_nxt;
    end
  end

  sop_clock_gate u_partial_gate (
      .i_clk    (i_clk),
      .i_en     (filter_issue_r),
      .i_test_en(1'b0),
      .o_clk    (partial_clk)
  );

  always_ff @(posedge partial_clk) begin
    partial_r <= partial_nxt;
  end

  // append the packed group to the partial word
  always_comb begin
    for (int p = 0; p < WINDOW; p++) begin
      window[p] = '0;
      if (p < GROUP && COUNT_W'(p) < fill_r) begin
        window[p] = partial_r[p%GROUP];
      end else if (p >= int'(fill_r) && p - int'(fill_r) < GROUP) begin
        window[p] = packed_group[(p-int'(fill_r))%GROUP];
      end
    end
  end

  assign fill_total = fill_r + keep_count;
  assign flush = state_r == SETUP_RUN && !filter_issue_r && fill_r != '0;

  always_comb begin
    partial_nxt  = partial_r;
    fill_nxt     = fill_r;
    word_idx_nxt = word_idx_r;
    wr_en        = 1'b0;
    wr_group     = window[GROUP-1:0];
    if (state_r == SETUP_PREP) begin
      fill_nxt     = '0;
      word_idx_nxt = '0;
    end else if (filter_issue_r) begin
      if (fill_total >= COUNT_W'(GROUP)) begin
        wr_en        = 1'b1;
        partial_nxt  = window[WINDOW-1:GROUP];
        fill_nxt     = fill_total - COUNT_W'(GROUP);
        word_idx_nxt = word_idx_r + PI_WORD_W'(1);
      end else begin
        partial_nxt = window[GROUP-1:0];
        fill_nxt = fill_total;
      end
    end else if (flush) begin
      wr_en        = 1'b1;
      wr_group     = partial_r;
      fill_nxt     = '0;
      word_idx_nxt = word_idx_r + PI_WORD_W'(1);
    end
  end

  // outputs
  assign o_cmd_ready = ready_r;
  assign o_done = done_r;
  assign o_done_buf = buf_r;
  assign o_params = '{
          n_log: n_log_r,
          k: k_r,
          block_full: block_full_r,
          edge_block: edge_block_r,
          edge_offset: edge_offset_r,
          edge_keep_high: edge_keep_high_r,
          u_min: u_min_r,
          rank_min: rank_min_r
      };
  assign o_wr_en = wr_en;
  assign o_wr_addr = (buf_r != '0) ? PI_ADDR_W'(PI_WORDS) + PI_ADDR_W'(word_idx_r) :
      PI_ADDR_W'(word_idx_r);
  assign o_wr_data = wr_group;

`ifndef SYNTHESIS
  a_cmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      i_cmd_buf
  ) && $stable(
      i_cmd_job
  ));
  a_ready_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_ready |-> state_r == SETUP_IDLE);
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
  a_job_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> i_cmd_job.k >= K_W'(K_MIN) && i_cmd_job.k <= K_W'(K_MAX) &&
      i_cmd_job.mode inside {RM_REPETITION, RM_PUNCTURING, RM_SHORTENING});
  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r < COUNT_W'(GROUP));
  a_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_en |-> word_idx_r < PI_WORD_W'(PI_WORDS));
  a_words_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_nxt |-> word_idx_r == PI_WORD_W'((int'(k_r) + CRC_LEN + GROUP - 1) >> GROUP_W));
  a_threshold_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_nxt |-> found_r);
`endif

endmodule
