module sop_ldpc_harq
  import sop_ldpc_pkg::*;
#(
    parameter int HARQ_WORDS = HARQ_WORDS_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // combine
    input  logic                          i_comb_start,
    input  logic                          i_comb_new,
    input  logic      [     REGION_W-1:0] i_comb_base,
    input  logic      [REGION_WORD_W-1:0] i_comb_words,
    input  logic                          i_req_valid,
    output logic                          o_req_ready,
    input  harq_req_t                     i_req,
    output logic                          o_comb_done,

    // load into the APP memory
    input  logic      i_load_start,
    input  load_cfg_t i_load_cfg,
    output logic      o_load_done,
    output logic      o_app_valid,
    output app_load_t o_app
);

  localparam int ADDR_W = $clog2(HARQ_WORDS);
  localparam int BANK_DEPTH = HARQ_WORDS / 2;
  localparam int BANK_ADDR_W = ADDR_W - 1;
  localparam logic signed [LLR_W:0] SUM_MAX = (LLR_W + 1)'(HARQ_MAX);
  localparam logic signed [LLR_W:0] SUM_MIN = -SUM_MAX;

  typedef logic [HARQ_LANES-1:0][LLR_W-1:0] word_t;

  // code block being combined
  logic                                       active_r;
  logic                                       new_r;
  logic  [     REGION_W-1:0]                  base_r;
  logic  [REGION_WORD_W-1:0]                  words_r;
  logic                                       last_written_r;
  logic                                       done_r;

  // accepted request, waiting for its bank
  logic                                       accept;
  logic                                       accept_clk;
  logic                                       a_valid_r;
  logic  [       ADDR_W-1:0]                  a_addr_r;
  logic  [REGION_WORD_W-1:0]                  a_word_r;
  logic  [   HARQ_LANES-1:0]                  a_mask_r;
  word_t                                      a_data_r;
  logic                                       a_last_r;
  logic                                       a_bank;
  logic                                       issue;
  logic                                       issue_late;
  logic                                       first;

  // read data returns, sum and early write back
  logic                                       c1_valid_r;
  logic                                       c1_late_r;
  logic  [       ADDR_W-1:0]                  c1_addr_r;
  logic  [              1:0]                  c1_bank_r;
  logic  [   HARQ_LANES-1:0]                  c1_mask_r;
  word_t                                      c1_data_r;
  logic                                       c1_last_r;
  logic                                       c1_first;
  logic  [              1:0]                  previous_en;
  word_t                                      previous;
  word_t                                      sum;

  // late write back, one cycle after the sum
  logic                                       c2_valid_r;
  logic  [       ADDR_W-1:0]                  c2_addr_r;
  word_t                                      c2_value_r;
  logic                                       c2_last_r;
  logic  [              1:0]                  early_write;
  logic  [              1:0]                  late_write;

  // loader slots on the banks
  logic  [              1:0]                  plan_read;
  logic  [              1:0]                  plan_bank;
  logic                                       load_read;
  logic                                       load_bank;
  logic  [       ADDR_W-1:0]                  load_addr;

  // zero fill
  logic  [              1:0]                  zero_valid;
  logic  [              1:0][     ADDR_W-1:0] zero_addr;
  logic  [              1:0]                  zero_grant;
  logic                                       zero_done;

  // bank ports
  logic  [              1:0]                  load_now;
  logic  [              1:0]                  busy_now;
  logic  [              1:0]                  free_next;
  logic  [              1:0]                  free_after;
  logic  [              1:0]                  combine_read;
  logic  [              1:0]                  bank_en;
  logic  [              1:0]                  bank_wr;
  logic  [              1:0][BANK_ADDR_W-1:0] bank_addr;
  word_t [              1:0]                  bank_wr_data;
  word_t [              1:0]                  bank_rd_data;

  function automatic logic [LLR_W-1:0] saturate(input logic signed [LLR_W:0] value);
    if (value > SUM_MAX) begin
      return SUM_MAX[LLR_W-1:0];
    end else if (value < SUM_MIN) begin
      return SUM_MIN[LLR_W-1:0];
    end
    return value[LLR_W-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r       <= 1'b0;
      new_r          <= 1'b0;
      last_written_r <= 1'b0;
      done_r         <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (i_comb_start) begin
        active_r       <= 1'b1;
        new_r          <= i_comb_new;
        last_written_r <= 1'b0;
      end else if (active_r) begin
        if ((|early_write && c1_last_r) || (|late_write && c2_last_r)) begin
          last_written_r <= 1'b1;
        end
        if (last_written_r && (!new_r || zero_done)) begin
          active_r <= 1'b0;
          done_r   <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_comb_start) begin
      base_r  <= i_comb_base;
      words_r <= i_comb_words;
    end
  end

  assign o_comb_done = done_r;

  // bank slots now, next cycle and the cycle after
  assign a_bank = a_addr_r[0];
  assign load_bank = load_addr[0];
  for (genvar bank = 0; bank < 2; bank++) begin : g_slot
    assign load_now[bank] = load_read && load_bank == 1'(bank);
    assign early_write[bank] = c1_valid_r && !c1_late_r && c1_bank_r[bank];
    assign late_write[bank] = c2_valid_r && c2_addr_r[0] == 1'(bank);
    assign busy_now[bank] = load_now[bank] || early_write[bank] || late_write[bank];
    assign free_next[bank] = !(plan_read[0] && plan_bank[0] == 1'(bank));
    assign free_after[bank] = !(plan_read[1] && plan_bank[1] == 1'(bank));
    assign combine_read[bank] = issue && a_bank == 1'(bank);
  end

  // a request writes its bank the cycle after the read, or one cycle later when the loader reads
  // the bank in between. a later request to the same word can only read after that write, so no
  // forwarding is needed
  assign issue = a_valid_r && !busy_now[a_bank] && (free_next[a_bank] || free_after[a_bank]);
  assign issue_late = !free_next[a_bank];

  // the accept register lets the rate recovery run a request ahead of a bank stall
  assign o_req_ready = i_rst_n && active_r && (!a_valid_r || issue);
  assign accept = i_req_valid && o_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else if (accept) begin
      a_valid_r <= 1'b1;
    end else if (issue) begin
      a_valid_r <= 1'b0;
    end
  end

  sop_clock_gate u_accept_gate (
      .i_clk    (i_clk),
      .i_en     (accept),
      .i_test_en(1'b0),
      .o_clk    (accept_clk)
  );

  always_ff @(posedge accept_clk) begin
    a_addr_r <= ADDR_W'(base_r + REGION_W'(i_req.word));
    a_word_r <= i_req.word;
    a_mask_r <= i_req.mask;
    a_data_r <= i_req.data;
    a_last_r <= i_req.last;
  end

  // read data and sum
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_valid_r <= 1'b0;
      c2_valid_r <= 1'b0;
    end else begin
      c1_valid_r <= issue;
      c2_valid_r <= c1_valid_r && c1_late_r;
    end
  end

  // the sum stage and the late slot load every cycle, their valid bits say when they count
  always_ff @(posedge i_clk) begin
    c1_late_r  <= issue_late;
    c1_addr_r  <= a_addr_r;
    c1_bank_r  <= {a_bank, !a_bank};
    c1_mask_r  <= a_mask_r;
    c1_data_r  <= a_data_r;
    c1_last_r  <= a_last_r;
    c2_addr_r  <= c1_addr_r;
    c2_value_r <= sum;
    c2_last_r  <= c1_last_r;
  end

  // for new data the first request to a word sees zeros in place of the stored word
  assign c1_first = new_r && first;

  assign previous_en = c1_bank_r & {2{!c1_first}};

  always_comb begin
    for (int lane = 0; lane < HARQ_LANES; lane++) begin
      previous[lane] = ({LLR_W{previous_en[0]}} & bank_rd_data[0][lane]) |
          ({LLR_W{previous_en[1]}} & bank_rd_data[1][lane]);
    end
  end

  for (genvar lane = 0; lane < HARQ_LANES; lane++) begin : g_sum
    logic signed [LLR_W:0] total;

    assign total = {c1_data_r[lane][LLR_W-1], c1_data_r[lane]} +
        {previous[lane][LLR_W-1], previous[lane]};
    assign sum[lane] = c1_mask_r[lane] ? saturate(total) : previous[lane];
  end

  // bank ports: loader, write back, combine read, zero fill
  for (genvar bank = 0; bank < 2; bank++) begin : g_port
    assign zero_grant[bank] = zero_valid[bank] && !busy_now[bank] && !combine_read[bank];

    assign bank_en[bank] = busy_now[bank] || combine_read[bank] || zero_grant[bank];
    assign bank_wr[bank] = early_write[bank] || late_write[bank] || zero_grant[bank];

    always_comb begin
      for (int lane = 0; lane < HARQ_LANES; lane++) begin
        bank_wr_data[bank][lane] = ({LLR_W{early_write[bank]}} & sum[lane]) |
            ({LLR_W{late_write[bank]}} & c2_value_r[lane]);
      end
    end

    always_comb begin
      bank_addr[bank] = zero_addr[bank][ADDR_W-1:1];
      if (load_now[bank]) begin
        bank_addr[bank] = load_addr[ADDR_W-1:1];
      end else if (early_write[bank]) begin
        bank_addr[bank] = c1_addr_r[ADDR_W-1:1];
      end else if (late_write[bank]) begin
        bank_addr[bank] = c2_addr_r[ADDR_W-1:1];
      end else if (combine_read[bank]) begin
        bank_addr[bank] = a_addr_r[ADDR_W-1:1];
      end
    end
  end

  sop_ram_1rw #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(HARQ_WORD_W)
  ) u_bank0 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (bank_en[0]),
      .i_wr     (bank_wr[0]),
      .i_addr   (bank_addr[0]),
      .i_wr_data(bank_wr_data[0]),
      .o_rd_data(bank_rd_data[0])
  );

  sop_ram_1rw #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(HARQ_WORD_W)
  ) u_bank1 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (bank_en[1]),
      .i_wr     (bank_wr[1]),
      .i_addr   (bank_addr[1]),
      .i_wr_data(bank_wr_data[1]),
      .o_rd_data(bank_rd_data[1])
  );

  sop_ldpc_harq_touch #(
      .ADDR_W(ADDR_W)
  ) u_touch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_comb_start),
      .i_base       (ADDR_W'(i_comb_base)),
      .i_words      (i_comb_words),
      .i_fill       (active_r && new_r),
      .i_lookup     (issue && new_r),
      .i_lookup_word(a_word_r),
      .o_first      (first),
      .o_zero_valid (zero_valid),
      .o_zero_addr  (zero_addr),
      .i_zero_grant (zero_grant),
      .o_done       (zero_done)
  );

  sop_ldpc_harq_load #(
      .ADDR_W(ADDR_W)
  ) u_load (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (i_load_start),
      .i_cfg      (i_load_cfg),
      .o_plan_read(plan_read),
      .o_plan_bank(plan_bank),
      .o_read     (load_read),
      .o_read_addr(load_addr),
      .i_bank_data(bank_rd_data),
      .o_done     (o_load_done),
      .o_app_valid(o_app_valid),
      .o_app      (o_app)
  );

`ifndef SYNTHESIS
  int unsigned accept_count_r;
  int unsigned write_count_r;
  int unsigned a_seq_r;
  int unsigned c1_seq_r;
  int unsigned c2_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_count_r <= 0;
      write_count_r  <= 0;
    end else begin
      if (accept) begin
        accept_count_r <= accept_count_r + 1;
        a_seq_r        <= accept_count_r;
      end
      if (issue) begin
        c1_seq_r <= a_seq_r;
      end
      c2_seq_r <= c1_seq_r;
      write_count_r <= write_count_r + 32'(|early_write) + 32'(|late_write);
    end
  end

  // every bank cycle has one owner, and a late write is never pushed out by the loader
  for (genvar bank = 0; bank < 2; bank++) begin : g_assert_bank
    a_one_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {load_now[bank], early_write[bank], late_write[bank], combine_read[bank], zero_grant[bank]}
    ));
  end
  a_one_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(late_write));
  a_late_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |late_write |-> c2_seq_r == write_count_r);
  a_early_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    |early_write |-> c1_seq_r == write_count_r + 32'(|late_write));
  a_req_in_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> i_req.word < words_r);
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req
  ));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_comb_start |-> !active_r);
  a_region_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_comb_start |-> 32'(i_comb_base) + 32'(i_comb_words) <= HARQ_WORDS);
  // the loader holds a bank for at most one slot per group, so a request waits at most one load
  localparam int REQ_WAIT_MAX = COLS * GROUPS + 8;
  logic [15:0] req_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_req_valid || o_req_ready) begin
      req_wait_r <= '0;
    end else begin
      req_wait_r <= req_wait_r + 1'b1;
    end
  end

  a_req_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(req_wait_r) < REQ_WAIT_MAX);
  a_idle_after_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> !o_comb_done && !o_load_done);
`endif

endmodule
