module ownership_formal
  import sop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_start,
    input logic                    i_stall,
    input logic                    i_abort,
    input leaf_kind_e              i_leaf_kind,
    input logic       [     L-1:0] i_kill,
    input logic                    i_surv_go,
    input slot_vec_t               i_surv_parent,
    input logic       [     L-1:0] i_surv_live,
    input logic       [     L-1:0] i_surv_bit,
    input logic                    i_llr_watch,
    input logic       [SLOT_W-1:0] i_llr_watch_slot,
    input logic                    i_psum_watch,
    input logic       [SLOT_W-1:0] i_psum_watch_slot
);

  localparam int N_LOG = 5;
  localparam int LEAVES = 1 << N_LOG;
  localparam int LEAF_CNT_W = N_LOG + 1;
  localparam int WORD_CNT_W = 1;
  localparam int FIRST_MULTIWORD_LEVEL = 5;
  localparam int SHARED_LEVEL = 2;

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_RUN,
    PH_SURV,
    PH_OUTCOME,
    PH_DRAIN
  } phase_e;

  // schedule
  phase_e phase_r;
  phase_e phase_nxt;
  logic [N_LOG_W-1:0] level_r;
  logic [N_LOG_W-1:0] level_nxt;
  logic [WORD_CNT_W-1:0] word_r;
  logic [WORD_CNT_W-1:0] word_nxt;
  logic [LEAF_CNT_W-1:0] leaf_r;
  logic [LEAF_CNT_W-1:0] leaf_nxt;
  logic [L-1:0] live_r;
  logic [L-1:0] live_nxt;

  logic op_fire;
  logic raw_wait;
  logic op_g;
  logic [N_LOG_W-1:0] g_level;
  logic op_pending_g;
  logic [WORD_CNT_W-1:0] last_word;
  logic [N_LOG_W-1:0] dest_level;
  logic [LEAF_CNT_W-1:0] next_leaf;
  logic surv_fire;
  logic dec_start;
  logic outcome_valid;

  // ghost versions, one bit per row and per path at every level
  logic [N_LOG-1:0] llr_def_r;
  logic [N_LOG-1:0] llr_def_nxt;
  logic [L-1:0][N_LOG-1:0] llr_row_r;
  logic [L-1:0][N_LOG-1:0] llr_row_nxt;
  logic [L-1:0][N_LOG-1:0] llr_path_r;
  logic [L-1:0][N_LOG-1:0] llr_path_nxt;
  logic [N_LOG-1:0] psum_valid_r;
  logic [N_LOG-1:0] psum_valid_nxt;
  logic [L-1:0][N_LOG-1:0] psum_row_r;
  logic [L-1:0][N_LOG-1:0] psum_row_nxt;
  logic [L-1:0][N_LOG-1:0] psum_path_r;
  logic [L-1:0][N_LOG-1:0] psum_path_nxt;

  logic wrote_r;
  logic [N_LOG_W-1:0] wrote_level_r;
  logic [L-1:0] wrote_live_r;

  row_ptr_t row_ptr;
  // the decode result of the path memory plays no part in the proof
  /* verilator lint_off UNUSEDSIGNAL */
  logic dec_done;
  result_status_e dec_status;
  logic [METRIC_W-1:0] dec_metric;
  logic [K_MAX-1:0] dec_payload;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [N_LOG_W-1:0] trailing_zeros(logic [LEAF_CNT_W-1:0] value);
    logic [N_LOG_W-1:0] count;
    count = N_LOG_W'(LEAF_CNT_W);
    for (int b = LEAF_CNT_W - 1; b >= 0; b--) begin
      if (value[b]) begin
        count = N_LOG_W'(b);
      end
    end
    return count;
  endfunction

  // sc tree walk
  assign last_word = (level_r >= N_LOG_W'(FIRST_MULTIWORD_LEVEL)) ? '1 : '0;
  assign dest_level = level_r - N_LOG_W'(1);
  assign next_leaf = leaf_r + LEAF_CNT_W'(1);
  assign g_level = trailing_zeros(leaf_r) + N_LOG_W'(1);
  assign op_g = (leaf_r != '0) && (level_r == g_level);
  assign op_pending_g = op_g && (word_r == '0);
  // a bank read at issue meets the write of the op before, so that op waits a cycle
  assign raw_wait = wrote_r && (wrote_level_r == level_r);
  assign op_fire = (phase_r == PH_RUN) && !(i_stall && word_r == '0) && !raw_wait && !i_abort;
  assign surv_fire = (phase_r == PH_SURV) && i_surv_go && !i_abort;
  assign dec_start = (phase_r == PH_IDLE) && i_start;
  assign outcome_valid = (phase_r == PH_OUTCOME);

  always_comb begin
    phase_nxt = phase_r;
    level_nxt = level_r;
    word_nxt  = word_r;
    leaf_nxt  = leaf_r;
    live_nxt  = live_r;

    if (op_fire && word_r != last_word) begin
      word_nxt = word_r + WORD_CNT_W'(1);
    end else if (op_fire && level_r != N_LOG_W'(1)) begin
      level_nxt = dest_level;
      word_nxt  = '0;
    end else if (op_fire) begin
      leaf_nxt  = next_leaf;
      level_nxt = trailing_zeros(next_leaf) + N_LOG_W'(1);
      word_nxt  = '0;
      unique case (i_leaf_kind)
        LEAF_PAYLOAD: phase_nxt = PH_SURV;
        LEAF_CRC: begin
          live_nxt = live_r & ~i_kill;
          if (next_leaf == LEAF_CNT_W'(LEAVES)) begin
            phase_nxt = PH_OUTCOME;
          end
        end
        default: begin
          if (next_leaf == LEAF_CNT_W'(LEAVES)) begin
            phase_nxt = PH_OUTCOME;
          end
        end
      endcase
    end

    // survivors descend from live parents only
    if (surv_fire) begin
      for (int s = 0; s < L; s++) begin
        live_nxt[s] = i_surv_live[s] && live_r[i_surv_parent[s]];
      end
      phase_nxt = (leaf_r == LEAF_CNT_W'(LEAVES)) ? PH_OUTCOME : PH_RUN;
    end

    if (phase_r == PH_OUTCOME) begin
      phase_nxt = PH_DRAIN;
    end
    if (phase_r == PH_DRAIN) begin
      phase_nxt = PH_IDLE;
    end
    if (i_abort && (phase_r == PH_RUN || phase_r == PH_SURV)) begin
      phase_nxt = PH_OUTCOME;
    end

    if (dec_start) begin
      phase_nxt = PH_RUN;
      level_nxt = N_LOG_W'(N_LOG);
      word_nxt  = '0;
      leaf_nxt  = '0;
      live_nxt  = L'(1);
    end
  end

  // A write gives the watched slot's row and path a one and every other row and path a
  // zero, so a read of a row holding another write than the reader's own path shows as
  // a mismatch for some choice of watched slot. Survivors copy paths as an eager copy would.
  always_comb begin
    llr_def_nxt    = llr_def_r;
    llr_row_nxt    = llr_row_r;
    llr_path_nxt   = llr_path_r;
    psum_valid_nxt = psum_valid_r;
    psum_row_nxt   = psum_row_r;
    psum_path_nxt  = psum_path_r;

    if (op_fire && word_r == '0) begin
      for (int v = 0; v < N_LOG; v++) begin
        if (int'(dest_level) == v) begin
          llr_def_nxt[v] = 1'b1;
          for (int l = 0; l < L; l++) begin
            llr_row_nxt[l][v]  = i_llr_watch && (int'(i_llr_watch_slot) == l);
            llr_path_nxt[l][v] = i_llr_watch && (int'(i_llr_watch_slot) == l);
          end
          // an f op moves the pointers of a partial-sum level it does not write
          psum_valid_nxt[v] = op_g;
          for (int l = 0; l < L; l++) begin
            if (op_g) begin
              psum_row_nxt[l][v]  = i_psum_watch && (int'(i_psum_watch_slot) == l);
              psum_path_nxt[l][v] = i_psum_watch && (int'(i_psum_watch_slot) == l);
            end
          end
        end
      end
    end

    if (surv_fire) begin
      for (int s = 0; s < L; s++) begin
        llr_path_nxt[s]  = llr_path_r[i_surv_parent[s]];
        psum_path_nxt[s] = psum_path_r[i_surv_parent[s]];
      end
    end

    if (dec_start) begin
      llr_def_nxt    = '0;
      psum_valid_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r       <= PH_IDLE;
      level_r       <= N_LOG_W'(N_LOG);
      word_r        <= '0;
      leaf_r        <= '0;
      live_r        <= L'(1);
      llr_def_r     <= '0;
      psum_valid_r  <= '0;
      wrote_r       <= 1'b0;
      wrote_level_r <= '0;
      wrote_live_r  <= '0;
    end else begin
      phase_r       <= phase_nxt;
      level_r       <= level_nxt;
      word_r        <= word_nxt;
      leaf_r        <= leaf_nxt;
      live_r        <= live_nxt;
      llr_def_r     <= llr_def_nxt;
      psum_valid_r  <= psum_valid_nxt;
      wrote_r       <= op_fire;
      wrote_level_r <= dest_level;
      wrote_live_r  <= live_r;
    end
  end

  always_ff @(posedge i_clk) begin
    llr_row_r   <= llr_row_nxt;
    llr_path_r  <= llr_path_nxt;
    psum_row_r  <= psum_row_nxt;
    psum_path_r <= psum_path_nxt;
  end

  sop_pathmem u_pathmem (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dec_start     (dec_start),
      .i_dec_k         (K_W'(LEAVES)),
      .i_ptr_set_valid (op_fire && word_r == '0),
      .i_ptr_set_level (dest_level),
      .o_row_ptr       (row_ptr),
      .i_leaf_valid    (1'b0),
      .i_leaf_type     ('0),
      .i_surv_valid    (surv_fire),
      .i_surv_parent   (i_surv_parent),
      .i_surv_bit      (i_surv_bit),
      .i_outcome_valid (outcome_valid),
      .i_outcome_status(ST_FAIL),
      .i_outcome_slot  ('0),
      .i_outcome_metric('0),
      .o_dec_done      (dec_done),
      .o_dec_status    (dec_status),
      .o_dec_metric    (dec_metric),
      .o_dec_payload   (dec_payload)
  );

  // reads and their expected versions
  logic in_tree;
  logic [L-1:0] llr_read_ok;
  logic [L-1:0] psum_read_ok;
  logic [L-1:0] llr_held;
  logic [L-1:0] psum_held;
  logic [N_LOG-1:0] psum_expected;
  logic llr_levels_ok;
  logic words_ok;
  logic walk_ok;

  assign in_tree = (phase_r == PH_RUN || phase_r == PH_SURV) && leaf_r != LEAF_CNT_W'(LEAVES);

  always_comb begin
    for (int b = 0; b < L; b++) begin
      llr_read_ok[b]  = 1'b1;
      psum_read_ok[b] = 1'b1;
      llr_held[b]     = 1'b1;
      psum_held[b]    = 1'b1;
      for (int v = 0; v < N_LOG; v++) begin
        if (llr_row_r[row_ptr[b][v]][v] != llr_path_r[b][v] && llr_def_r[v]) begin
          llr_held[b] = 1'b0;
        end
        if (psum_row_r[row_ptr[b][v]][v] != psum_path_r[b][v] && psum_valid_r[v]) begin
          psum_held[b] = 1'b0;
        end
        if (op_fire && int'(level_r) == v) begin
          llr_read_ok[b] = llr_def_r[v] && llr_row_r[row_ptr[b][v]][v] == llr_path_r[b][v];
        end
      end
      for (int j = 0; j < N_LOG; j++) begin
        if (op_fire && op_g && j < int'(level_r) - 1) begin
          if (!psum_valid_r[j] || psum_row_r[row_ptr[b][j]][j] != psum_path_r[b][j]) begin
            psum_read_ok[b] = 1'b0;
          end
        end
      end
    end
  end

  // partial-sum levels still owed to a later g op
  always_comb begin
    for (int j = 0; j < N_LOG; j++) begin
      if (leaf_r == '0) begin
        psum_expected[j] = 1'b0;
      end else if (j < int'(level_r) - 1) begin
        psum_expected[j] = 1'b1;
      end else if (j == int'(level_r) - 1) begin
        psum_expected[j] = !op_pending_g;
      end else begin
        psum_expected[j] = leaf_r[j];
      end
    end
  end

  always_comb begin
    llr_levels_ok = 1'b1;
    for (int v = 0; v < N_LOG; v++) begin
      if (v >= int'(level_r) && !llr_def_r[v]) begin
        llr_levels_ok = 1'b0;
      end
    end
  end

  // later words of an op find their level already set and defined
  always_comb begin
    words_ok = 1'b1;
    for (int v = 0; v < N_LOG; v++) begin
      if (word_r != '0 && int'(dest_level) == v && !llr_def_r[v]) begin
        words_ok = 1'b0;
      end
    end
    for (int l = 0; l < L; l++) begin
      if (word_r != '0 && row_ptr[l][dest_level] != SLOT_W'(l)) begin
        words_ok = 1'b0;
      end
    end
  end

  assign walk_ok = level_r >= N_LOG_W'(1) && level_r <= N_LOG_W'(N_LOG) &&
      (leaf_r == '0 || level_r <= g_level) &&
      (word_r == '0 || level_r >= N_LOG_W'(FIRST_MULTIWORD_LEVEL)) &&
      (phase_r != PH_SURV || op_pending_g) && words_ok;

  // reads of a watched version through another slot's row
  logic llr_shared_read;
  logic psum_shared_read;

  always_comb begin
    llr_shared_read  = 1'b0;
    psum_shared_read = 1'b0;
    for (int b = 0; b < L; b++) begin
      if (op_fire && level_r == N_LOG_W'(SHARED_LEVEL) && live_r[b] &&
          row_ptr[b][SHARED_LEVEL] != SLOT_W'(b) && llr_path_r[b][SHARED_LEVEL]) begin
        llr_shared_read = 1'b1;
      end
      if (op_fire && op_g && level_r == N_LOG_W'(SHARED_LEVEL) && live_r[b] &&
          row_ptr[b][0] != SLOT_W'(b) && psum_path_r[b][0]) begin
        psum_shared_read = 1'b1;
      end
    end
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
  end

  // Checks hold in reset as well. Gating them on the reset input would let the
  // multiclock solver raise the reset between edges from an unchecked state.
  always_comb begin
    if (!init_r) begin
      for (int a = 0; a < L; a++) begin
        for (int b = 0; b < L; b++) begin
          if (a != b && wrote_r && wrote_live_r[b]) begin
            assert (row_ptr[b][wrote_level_r] != SLOT_W'(a));
          end
        end
      end
      for (int b = 0; b < L; b++) begin
        if (live_r[b]) begin
          assert (llr_read_ok[b]);
          assert (psum_read_ok[b]);
          assert (llr_held[b]);
          assert (psum_held[b]);
        end
      end
      assert (!wrote_r || wrote_level_r < N_LOG_W'(N_LOG));
      assert (!(op_fire && wrote_r && wrote_level_r == level_r));
      assert (leaf_r <= LEAF_CNT_W'(LEAVES));
      assert (phase_r != PH_RUN || leaf_r != LEAF_CNT_W'(LEAVES));
      assert (phase_r <= PH_DRAIN);
      if (in_tree) begin
        assert (walk_ok);
        assert (llr_levels_ok);
        assert (psum_valid_r == psum_expected);
      end
    end
  end

  always_comb begin
    if (!init_r) begin
      cover (llr_shared_read);
      cover (psum_shared_read);
    end
  end
`else
  for (genvar a = 0; a < L; a++) begin : g_owner
    for (genvar b = 0; b < L; b++) begin : g_reader
      if (a != b) begin : g_other
        a_ownership :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            wrote_r && wrote_live_r[b] |-> row_ptr[b][wrote_level_r] != SLOT_W'(a));
      end
    end
  end

  for (genvar b = 0; b < L; b++) begin : g_slot
    a_llr_read_version :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        op_fire && live_r[b] |-> llr_read_ok[b]);
    a_psum_read_version :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        op_fire && op_g && live_r[b] |-> psum_read_ok[b]);
    a_llr_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r[b] |-> llr_held[b]);
    a_psum_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r[b] |-> psum_held[b]);
  end

  a_no_read_of_last_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op_fire && wrote_r |-> wrote_level_r != level_r);

  a_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_tree |-> walk_ok && llr_levels_ok);
  a_psum_levels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_tree |-> psum_valid_r == psum_expected);
`endif

endmodule
