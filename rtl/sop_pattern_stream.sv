module sop_pattern_stream
  import sop_pkg::*;
  import sop_pattern_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                        i_dec_start,
    input  logic            [BUF_W-1:0] i_dec_buf,
    output logic            [BUF_W-1:0] o_buf,
    input  pattern_params_t             i_params,

    output logic                 o_rd_en,
    output logic [PI_ADDR_W-1:0] o_rd_addr,
    input  logic [   WORD_W-1:0] i_rd_data,

    output logic       o_leaf_type_valid,
    output leaf_type_t o_leaf_type,
    input  logic       i_leaf_type_pop
);

  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_PTR_W = 2;
  localparam int FIFO_COUNT_W = 3;

  // issue
  logic                          active_r;
  logic                          active_nxt;
  logic       [       BUF_W-1:0] buf_r;
  logic       [      LEAF_W-1:0] u_r;
  logic       [      LEAF_W-1:0] u_nxt;
  logic       [      LEAF_W-1:0] u_last;
  logic       [FIFO_COUNT_W-1:0] occupancy;
  logic                          issue;

  // rank and eligibility stage
  logic                          rank_valid_r;
  logic       [      RANK_W-1:0] rank_r;
  logic                          eligible;

  // frozen decision stage
  logic                          type_valid_r;
  logic                          non_frozen_r;
  logic                          non_frozen_nxt;

  // pi lookup
  logic       [        KC_W-1:0] k_count_r;
  logic       [        KC_W-1:0] k_count_nxt;
  logic       [   PI_WORD_W-1:0] word_idx_r;
  logic       [   PI_WORD_W-1:0] word_idx_nxt;
  logic       [      WORD_W-1:0] cur_word_r;
  logic                          word_load;
  logic                          word_clk;
  fetch_e                        fetch_r;
  fetch_e                        fetch_nxt;
  logic                          rd_en;
  logic       [       BUF_W-1:0] rd_buf;
  logic       [   PI_WORD_W-1:0] rd_word;
  logic       [        PI_W-1:0] pi_value;
  logic                          advance;
  leaf_type_t                    leaf_type;

  // leaf-type fifo
  leaf_type_t                    fifo_rows      [FIFO_DEPTH];
  logic       [  FIFO_PTR_W-1:0] wr_ptr_r;
  logic       [  FIFO_PTR_W-1:0] rd_ptr_r;
  logic       [FIFO_COUNT_W-1:0] count_r;
  logic       [FIFO_COUNT_W-1:0] count_nxt;
  logic                          fifo_wr;
  logic                          fifo_rd;

  // issue one u a cycle while the fifo has room for everything in flight
  assign occupancy = count_r + FIFO_COUNT_W'(rank_valid_r) + FIFO_COUNT_W'(type_valid_r);
  assign issue = active_r && occupancy < FIFO_COUNT_W'(FIFO_DEPTH);
  assign u_last = LEAF_W'((BOUND_W'(1) << i_params.n_log) - BOUND_W'(1));

  always_comb begin
    active_nxt = active_r;
    u_nxt      = u_r;
    if (i_dec_start) begin
      active_nxt = 1'b1;
      u_nxt      = '0;
    end else if (issue) begin
      u_nxt = u_r + LEAF_W'(1);
      if (u_r == u_last) begin
        active_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= 1'b0;
      u_r          <= '0;
      rank_valid_r <= 1'b0;
      type_valid_r <= 1'b0;
    end else begin
      active_r     <= active_nxt;
      u_r          <= u_nxt;
      rank_valid_r <= issue && !i_dec_start;
      type_valid_r <= rank_valid_r && !i_dec_start;
    end
  end

  always_ff @(posedge i_clk) begin
    rank_r       <= sop_tables_pkg::RANK[u_r];
    non_frozen_r <= non_frozen_nxt;
    if (i_dec_start) begin
      buf_r <= i_dec_buf;
    end
  end

  assign non_frozen_nxt = eligible && rank_r >= i_params.rank_min;

  sop_pattern_eligible u_eligible (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (issue),
      .i_u        (u_r),
      .i_n_log    (i_params.n_log),
      .i_bound    (i_params.bound),
      .i_keep_high(i_params.keep_high),
      .i_u_min    (i_params.u_min),
      .o_eligible (eligible)
  );

  // leaf type of the k-th non-frozen leaf
  assign pi_value = cur_word_r[k_count_r[GROUP_W-1:0]*PI_W+:PI_W];
  assign advance  = type_valid_r && non_frozen_r && k_count_r[GROUP_W-1:0] == '1;

  always_comb begin
    leaf_type.kind  = LEAF_FROZEN;
    leaf_type.index = '0;
    if (non_frozen_r) begin
      if (pi_value < PI_W'(i_params.k)) begin
        leaf_type.kind  = LEAF_PAYLOAD;
        leaf_type.index = KC_W'(pi_value);
      end else begin
        leaf_type.kind  = LEAF_CRC;
        leaf_type.index = KC_W'(pi_value - PI_W'(i_params.k));
      end
    end
  end

  // pi words, each read one cycle before the leaf that opens it
  always_comb begin
    k_count_nxt  = k_count_r;
    word_idx_nxt = word_idx_r;
    fetch_nxt    = FETCH_NONE;
    rd_en        = 1'b0;
    rd_buf       = buf_r;
    rd_word      = word_idx_r + PI_WORD_W'(1);
    if (i_dec_start) begin
      k_count_nxt  = '0;
      word_idx_nxt = '0;
      rd_en        = 1'b1;
      rd_buf       = i_dec_buf;
      rd_word      = '0;
      fetch_nxt    = FETCH_FIRST;
    end else begin
      if (type_valid_r && non_frozen_r) begin
        k_count_nxt = k_count_r + KC_W'(1);
      end
      if (advance) begin
        word_idx_nxt = word_idx_r + PI_WORD_W'(1);
      end
      if (rank_valid_r && non_frozen_nxt && k_count_nxt[GROUP_W-1:0] == '1) begin
        rd_en     = 1'b1;
        rd_word   = PI_WORD_W'(k_count_nxt >> GROUP_W) + PI_WORD_W'(1);
        fetch_nxt = FETCH_NEXT;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_r    <= FETCH_NONE;
      k_count_r  <= '0;
      word_idx_r <= '0;
    end else begin
      fetch_r    <= fetch_nxt;
      k_count_r  <= k_count_nxt;
      word_idx_r <= word_idx_nxt;
    end
  end

  assign word_load = !i_dec_start && (fetch_r == FETCH_FIRST || advance);

  sop_clock_gate u_word_gate (
      .i_clk    (i_clk),
      .i_en     (word_load),
      .i_test_en(1'b0),
      .o_clk    (word_clk)
  );

  always_ff @(posedge word_clk) begin
    cur_word_r <= i_rd_data;
  end

  // leaf-type fifo
  assign fifo_wr = type_valid_r && !i_dec_start;
  assign fifo_rd = i_leaf_type_pop && count_r != '0 && !i_dec_start;

  always_comb begin
    count_nxt = count_r;
    if (i_dec_start) begin
      count_nxt = '0;
    end else begin
      count_nxt = count_r + FIFO_COUNT_W'(fifo_wr) - FIFO_COUNT_W'(fifo_rd);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      count_r <= count_nxt;
      if (i_dec_start) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
      end else begin
        if (fifo_wr) begin
          wr_ptr_r <= wr_ptr_r + FIFO_PTR_W'(1);
        end
        if (fifo_rd) begin
          rd_ptr_r <= rd_ptr_r + FIFO_PTR_W'(1);
        end
      end
    end
  end

  for (genvar row = 0; row < FIFO_DEPTH; row++) begin : g_row
    logic       row_clk;
    leaf_type_t row_r;

    sop_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (fifo_wr && wr_ptr_r == FIFO_PTR_W'(row)),
        .i_test_en(1'b0),
        .o_clk    (row_clk)
    );

    always_ff @(posedge row_clk) begin
      row_r <= leaf_type;
    end

    assign fifo_rows[row] = row_r;
  end

  // outputs
  assign o_buf = buf_r;
  assign o_rd_en = rd_en;
  assign o_rd_addr = (rd_buf != '0) ? PI_ADDR_W'(PI_WORDS) + PI_ADDR_W'(rd_word) :
      PI_ADDR_W'(rd_word);
  assign o_leaf_type_valid = count_r != '0;
  assign o_leaf_type = fifo_rows[rd_ptr_r];

`ifndef SYNTHESIS
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_leaf_type_pop |-> o_leaf_type_valid);
  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fifo_wr |-> count_r < FIFO_COUNT_W'(FIFO_DEPTH) || fifo_rd);
  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occupancy <= FIFO_COUNT_W'(FIFO_DEPTH));
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_leaf_type_valid && !i_leaf_type_pop && !i_dec_start |=>
      o_leaf_type_valid && $stable(
      o_leaf_type
  ));
  a_one_leaf_a_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_leaf_type_pop && !i_dec_start && (active_r || rank_valid_r || type_valid_r ||
      count_r > FIFO_COUNT_W'(1)) |=> o_leaf_type_valid);
  a_next_word_arriving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      advance && !i_dec_start |-> fetch_r == FETCH_NEXT && word_idx_nxt == $past(
      rd_word
  ));
  a_next_word_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch_r == FETCH_NEXT && !i_dec_start |-> advance);
  a_read_in_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_en |-> rd_word < PI_WORD_W'(PI_WORDS));
  a_pi_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      type_valid_r && non_frozen_r |->
      k_count_r < KC_W'(i_params.k) + KC_W'(CRC_LEN) &&
      pi_value < PI_W'(i_params.k) + PI_W'(CRC_LEN));
`endif

endmodule
