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
  localparam int TABLE_IDX_W = 8;

  typedef logic [GROUP-1:0][PI_W-1:0] pi_group_t;

  // command and job
  setup_state_e                                      state_r;
  setup_state_e                                      state_nxt;
  logic                                              ready_r;
  logic                                              done_r;
  logic                                              done_nxt;
  logic                                              accept;
  logic                                              job_clk;
  logic         [       BUF_W-1:0]                   buf_r;
  logic         [     N_LOG_W-1:0]                   n_log_r;
  rm_mode_e                                          mode_r;
  logic         [     BOUND_W-1:0]                   e_r;
  logic         [         K_W-1:0]                   k_r;

  // eligibility bounds
  logic         [     BOUND_W-1:0]                   code_len;
  logic         [     ARITH_W-1:0]                   three_n;
  logic         [     ARITH_W-1:0]                   nine_n;
  logic         [     BOUND_W-1:0]                   extra_high;
  logic         [     BOUND_W-1:0]                   extra_low;
  logic                                              bound_clk;
  logic         [     BOUND_W-1:0]                   bound;
  logic         [      LEAF_W-1:0]                   bound_nxt;
  logic         [      LEAF_W-1:0]                   bound_r;
  logic                                              keep_high_r;
  logic         [     BOUND_W-1:0]                   u_min_r;
  logic         [     BOUND_W-1:0]                   u_min_nxt;

  // reliability walk
  logic                                              walk_bottom_r;
  logic                                              walk_bottom_nxt;
  logic         [    REMAIN_W-1:0]                   remaining_init;
  logic                                              walk_issue_r;
  logic                                              walk_issue_nxt;
  logic         [      WALK_W-1:0]                   walk_addr_r;
  logic         [      WALK_W-1:0]                   walk_addr_nxt;
  logic         [  WALK_LANES-1:0][      LEAF_W-1:0] walk_u;
  logic         [  WALK_LANES-1:0]                   walk_eligible;
  logic         [  WALK_LANES-1:0]                   walk_counted;
  logic                                              walk_valid_r;
  logic         [      WALK_W-1:0]                   walk_group_r;
  logic         [  WALK_LANES-1:0][WALK_COUNT_W-1:0] walk_prefix;
  logic         [  WALK_LANES-1:0]                   walk_hit;
  logic         [ WALK_LANE_W-1:0]                   hit_lane;
  logic         [      RANK_W-1:0]                   hit_position;
  logic         [    REMAIN_W-1:0]                   remaining_r;
  logic         [    REMAIN_W-1:0]                   remaining_nxt;
  logic                                              found_r;
  logic                                              found_nxt;
  logic         [      RANK_W-1:0]                   rank_min_r;
  logic         [      RANK_W-1:0]                   rank_min_nxt;
  logic                                              walk_done;

  // pi filter
  logic         [        PI_W-1:0]                   pi_base_r;
  logic                                              filter_issue_r;
  logic                                              filter_issue_nxt;
  logic         [    FILTER_W-1:0]                   filter_idx_r;
  logic         [    FILTER_W-1:0]                   filter_idx_nxt;
  logic         [FILTER_LANES-1:0]                   entry_keep;
  logic         [FILTER_LANES-1:0][        PI_W-1:0] entry_value;
  logic         [FILTER_LANES-1:0][     GROUP_W-1:0] entry_slot;
  logic         [       GROUP_W:0]                   fill_total;
  logic                                              partial_clk;
  pi_group_t                                         partial_r;
  pi_group_t                                         partial_nxt;
  logic         [     GROUP_W-1:0]                   fill_r;
  logic         [     GROUP_W-1:0]                   fill_nxt;
  logic         [   PI_WORD_W-1:0]                   word_idx_r;
  logic         [   PI_WORD_W-1:0]                   word_idx_nxt;
  logic                                              flush;
  logic                                              filter_done;
  logic                                              wr_en;
  pi_group_t                                         wr_group;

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

  // interleaver positions at or above n - e (puncturing) or below e
  // (shortening) are kept, and repetition keeps everything above zero
  assign bound = (mode_r == RM_PUNCTURING) ? code_len - e_r : e_r;
  assign bound_nxt = (mode_r == RM_REPETITION) ? '0 :
      LEAF_W'(bound << (N_LOG_W'(N_LOG_MAX) - n_log_r));

  sop_clock_gate u_bound_gate (
      .i_clk    (i_clk),
      .i_en     (state_r == SETUP_PREP),
      .i_test_en(1'b0),
      .o_clk    (bound_clk)
  );

  always_ff @(posedge bound_clk) begin
    bound_r       <= bound_nxt;
    keep_high_r   <= mode_r != RM_SHORTENING;
    walk_bottom_r <= walk_bottom_nxt;
    u_min_r       <= u_min_nxt;
    pi_base_r     <= PI_W'(KC_MAX - CRC_LEN) - PI_W'(k_r);
  end

  // walk direction and target
  // Shortening keeps e indices and repetition keeps n, so the threshold is
  // also the (total - kc + 1)th eligible entry from the least reliable end.
  // That end is nearer for shortening and for repetition with kc above n / 2,
  // which keeps every walk within 85 steps.
  always_comb begin
    logic [REMAIN_W-1:0] kc;
    logic [REMAIN_W-1:0] total;
    kc = REMAIN_W'(k_r) + REMAIN_W'(CRC_LEN);
    total = (mode_r == RM_SHORTENING) ? REMAIN_W'(e_r) : REMAIN_W'(code_len);
    walk_bottom_nxt = (mode_r == RM_SHORTENING) ||
        (mode_r == RM_REPETITION && (BOUND_W'(kc) << 1) > code_len + BOUND_W'(1));
    remaining_init = walk_bottom_nxt ? total - kc + REMAIN_W'(1) : kc;
  end

  // walk issue, one step of the table address a cycle
  always_comb begin
    walk_issue_nxt = walk_issue_r;
    walk_addr_nxt  = walk_addr_r;
    if (state_r == SETUP_PREP) begin
      walk_issue_nxt = 1'b1;
      walk_addr_nxt  = walk_bottom_nxt ? '0 : ~WALK_START[n_log_r];
    end else if (walk_issue_r) begin
      walk_addr_nxt = walk_bottom_r ? walk_addr_r + WALK_W'(1) : walk_addr_r - WALK_W'(1);
      if (walk_addr_r == {WALK_W{walk_bottom_r}} || found_nxt) begin
        walk_issue_nxt = 1'b0;
      end
    end
  end

  // lane j holds table entry j of the step, which is entry j in walk order
  // from the least reliable end and entry WALK_LANES - 1 - j from the other
  for (genvar j = 0; j < WALK_LANES; j++) begin : g_walk
    assign walk_u[j] = sop_tables_pkg::RELIABILITY[{walk_addr_r, WALK_LANE_W'(j)}];

    sop_pattern_eligible u_eligible (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_valid    (walk_issue_r),
        .i_u        (walk_u[j]),
        .i_n_log    (n_log_r),
        .i_bound    (bound_r),
        .i_keep_high(keep_high_r),
        .i_u_min    (u_min_r),
        .o_eligible (walk_eligible[j])
    );

    assign walk_counted[j] = walk_bottom_r ? walk_eligible[j] : walk_eligible[WALK_LANES-1-j];
  end

  // count eligible entries in walk order up to the target
  always_comb begin
    logic [WALK_COUNT_W-1:0] running;
    running  = '0;
    hit_lane = '0;
    for (int j = 0; j < WALK_LANES; j++) begin
      running = running + WALK_COUNT_W'(walk_counted[j]);
      walk_prefix[j] = running;
      walk_hit[j] = walk_counted[j] && REMAIN_W'(walk_prefix[j]) == remaining_r;
      hit_lane = hit_lane | ({WALK_LANE_W{walk_hit[j]}} & WALK_LANE_W'(j));
    end
  end

  assign hit_position = {walk_group_r, walk_bottom_r ? hit_lane : ~hit_lane};

  always_comb begin
    found_nxt     = found_r;
    remaining_nxt = remaining_r;
    rank_min_nxt  = rank_min_r;
    if (state_r == SETUP_PREP) begin
      found_nxt     = 1'b0;
      remaining_nxt = remaining_init;
      rank_min_nxt  = '0;
    end else if (walk_valid_r && !found_r) begin
      remaining_nxt = remaining_r - REMAIN_W'(walk_prefix[WALK_LANES-1]);
      if (walk_hit != '0) begin
        found_nxt    = 1'b1;
        rank_min_nxt = hit_position;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_issue_r <= 1'b0;
      walk_addr_r  <= '0;
      walk_valid_r <= 1'b0;
      remaining_r  <= '0;
      found_r      <= 1'b0;
    end else begin
      walk_issue_r <= walk_issue_nxt;
      walk_addr_r  <= walk_addr_nxt;
      walk_valid_r <= walk_issue_r;
      remaining_r  <= remaining_nxt;
      found_r      <= found_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    walk_group_r <= walk_addr_r;
    rank_min_r   <= rank_min_nxt;
  end

  // filter issue, two table entries a cycle
  always_comb begin
    filter_issue_nxt = filter_issue_r;
    filter_idx_nxt   = filter_idx_r;
    if (state_r == SETUP_PREP) begin
      filter_issue_nxt = 1'b1;
      filter_idx_nxt   = '0;
    end else if (filter_issue_r) begin
      filter_idx_nxt = filter_idx_r + FILTER_W'(1);
      if (filter_idx_r == FILTER_W'(FILTER_STEPS - 1)) begin
        filter_issue_nxt = 1'b0;
      end
    end
  end

  // keep entries at or above 164 - kc, in table order
  always_comb begin
    logic [GROUP_W-1:0] slot;
    slot = fill_r;
    for (int j = 0; j < FILTER_LANES; j++) begin
      logic [PI_W-1:0] entry;
      entry = sop_tables_pkg::CRC_INTERLEAVER[TABLE_IDX_W'({filter_idx_r, FILTER_LANE_W'(j)})];
      entry_keep[j] = entry >= pi_base_r;
      entry_value[j] = entry - pi_base_r;
      entry_slot[j] = slot;
      slot = slot + GROUP_W'(entry_keep[j]);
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

  // kept entries land at the next free bytes of the partial word
  // Slots wrap, so an entry that overflows a full word already sits in byte 0
  // of the next one, and the bytes above the fill level are stale.
  always_comb begin
    partial_nxt = partial_r;
    for (int j = FILTER_LANES - 1; j >= 0; j--) begin
      if (entry_keep[j]) begin
        partial_nxt[entry_slot[j]] = entry_value[j];
      end
    end
  end

  assign fill_total = {1'b0, fill_r} + (GROUP_W + 1)'($countones(entry_keep));
  assign flush = state_r == SETUP_RUN && !filter_issue_r && fill_r != '0;

  always_comb begin
    fill_nxt     = fill_r;
    word_idx_nxt = word_idx_r;
    wr_en        = 1'b0;
    wr_group     = partial_nxt;
    if (state_r == SETUP_PREP) begin
      fill_nxt     = '0;
      word_idx_nxt = '0;
    end else if (filter_issue_r) begin
      fill_nxt = fill_total[GROUP_W-1:0];
      if (fill_total[GROUP_W]) begin
        wr_en        = 1'b1;
        word_idx_nxt = word_idx_r + PI_WORD_W'(1);
      end
      // low bytes below the fill level still hold the written word, not the
      // entries that wrapped into the next one
      for (int p = 0; p < FILTER_LANES - 1; p++) begin
        if (GROUP_W'(p) < fill_r) begin
          wr_group[p] = partial_r[p];
        end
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
          bound: bound_r,
          keep_high: keep_high_r,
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
  a_walk_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SETUP_PREP |-> remaining_init != '0);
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
