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

  // read data returns, sum with forwarding
  logic                                       c1_valid_r;
  logic  [       ADDR_W-1:0]                  c1_addr_r;
  logic                                       c1_first;
  logic  [   HARQ_LANES-1:0]                  c1_mask_r;
  word_t                                      c1_data_r;
  logic                                       c1_last_r;
  logic                                       c1_late_r;
  word_t                                      stored;
  word_t                                      sum;

  // write back two cycles after the read, or three for a late slot
  logic                                       c2_valid_r;
  logic  [       ADDR_W-1:0]                  c2_addr_r;
  word_t                                      c2_value_r;
  logic                                       c2_last_r;
  logic                                       c2_late_r;
  logic                                       c3_valid_r;
  logic  [       ADDR_W-1:0]                  c3_addr_r;
  word_t                                      c3_value_r;
  logic                                       c3_last_r;
  logic                                       c2_write;
  logic                                       write;
  logic                                       write_bank;
  logic  [       ADDR_W-1:0]                  write_addr;
  word_t                                      write_value;
  logic                                       write_last;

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
  logic  [              1:0]                  busy_now;
  logic  [              1:0]                  free_early;
  logic  [              1:0]                  free_late;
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
        if (write && write_last) begin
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

  // one write back a cycle at most, in request order
  assign c2_write = c2_valid_r && !c2_late_r;
  assign write = c2_write || c3_valid_r;
  assign write_addr = c2_write ? c2_addr_r : c3_addr_r;
  assign write_value = c2_write ? c2_value_r : c3_value_r;
  assign write_last = c2_write ? c2_last_r : c3_last_r;
  assign write_bank = write_addr[0];

  // bank slots now, two cycles ahead and three cycles ahead
  assign a_bank = a_addr_r[0];
  assign load_bank = load_addr[0];
  for (genvar bank = 0; bank < 2; bank++) begin : g_slot
    assign busy_now[bank] = (load_read && load_bank == 1'(bank)) || (write && write_bank == 1'(bank));
    assign free_early[bank] = !(plan_read[0] && plan_bank[0] == 1'(bank)) && !(c1_valid_r && c1_late_r);
    assign free_late[bank] = !(plan_read[1] && plan_bank[1] == 1'(bank));
  end

  // the late slot keeps a bank at one request every two cycles whatever the order of the banks,
  // the early one is taken when the loader holds the late one, and never beside a late write of
  // the request ahead because the write port takes one word a cycle
  assign issue = a_valid_r && !busy_now[a_bank] && (free_late[a_bank] || free_early[a_bank]);
  assign issue_late = free_late[a_bank];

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

  always_ff @(posedge i_clk) begin
    if (accept) begin
      a_addr_r <= ADDR_W'(base_r + REGION_W'(i_req.word));
      a_word_r <= i_req.word;
      a_mask_r <= i_req.mask;
      a_data_r <= i_req.data;
      a_last_r <= i_req.last;
    end
  end

  // read data and sum
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_valid_r <= 1'b0;
      c2_valid_r <= 1'b0;
      c3_valid_r <= 1'b0;
    end else begin
      c1_valid_r <= issue;
      c2_valid_r <= c1_valid_r;
      c3_valid_r <= c2_valid_r && c2_late_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      c1_addr_r <= a_addr_r;
      c1_mask_r <= a_mask_r;
      c1_data_r <= a_data_r;
      c1_last_r <= a_last_r;
      c1_late_r <= issue_late;
    end
  end

  // for new data the first request to a word sees zeros in place of the stored word
  assign c1_first = new_r && first;

  // an older request still ahead of its write back is newer than what the bank returned
  always_comb begin
    if (c2_valid_r && c2_addr_r == c1_addr_r) begin
      stored = c2_value_r;
    end else if (c3_valid_r && c3_addr_r == c1_addr_r) begin
      stored = c3_value_r;
    end else begin
      stored = bank_rd_data[c1_addr_r[0]];
    end
  end

  for (genvar lane = 0; lane < HARQ_LANES; lane++) begin : g_sum
    logic signed [LLR_W:0] addend;
    logic signed [LLR_W:0] previous;
    logic signed [LLR_W:0] total;

    assign addend = {c1_data_r[lane][LLR_W-1], c1_data_r[lane]};
    assign previous = c1_first ? '0 : {stored[lane][LLR_W-1], stored[lane]};
    assign total = addend + previous;

    always_comb begin
      if (c1_mask_r[lane]) begin
        sum[lane] = saturate(total);
      end else if (c1_first) begin
        sum[lane] = '0;
      end else begin
        sum[lane] = stored[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (c1_valid_r) begin
      c2_addr_r  <= c1_addr_r;
      c2_value_r <= sum;
      c2_last_r  <= c1_last_r;
      c2_late_r  <= c1_late_r;
    end
    if (c2_valid_r) begin
      c3_addr_r  <= c2_addr_r;
      c3_value_r <= c2_value_r;
      c3_last_r  <= c2_last_r;
    end
  end

  // bank ports: loader, write back, combine read, zero fill
  for (genvar bank = 0; bank < 2; bank++) begin : g_port
    assign zero_grant[bank] = zero_valid[bank] && !busy_now[bank] && !(issue && a_bank == 1'(bank));

    always_comb begin
      bank_en[bank]      = 1'b1;
      bank_wr[bank]      = 1'b0;
      bank_addr[bank]    = zero_addr[bank][ADDR_W-1:1];
      bank_wr_data[bank] = '0;
      if (load_read && load_bank == 1'(bank)) begin
        bank_addr[bank] = load_addr[ADDR_W-1:1];
      end else if (write && write_bank == 1'(bank)) begin
        bank_wr[bank]      = 1'b1;
        bank_addr[bank]    = write_addr[ADDR_W-1:1];
        bank_wr_data[bank] = write_value;
      end else if (issue && a_bank == 1'(bank)) begin
        bank_addr[bank] = a_addr_r[ADDR_W-1:1];
      end else if (zero_grant[bank]) begin
        bank_wr[bank] = 1'b1;
      end else begin
        bank_en[bank] = 1'b0;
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
  int unsigned c3_seq_r;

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
      if (c1_valid_r) begin
        c2_seq_r <= c1_seq_r;
      end
      if (c2_valid_r) begin
        c3_seq_r <= c2_seq_r;
      end
      if (write) begin
        write_count_r <= write_count_r + 1;
      end
    end
  end

  // every bank cycle has one owner, and a write back is never pushed out by the loader
  for (genvar bank = 0; bank < 2; bank++) begin : g_assert_bank
    a_one_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {
          load_read && load_bank == 1'(bank),
          write && write_bank == 1'(bank),
          issue && a_bank == 1'(bank),
          zero_grant[bank]
        }
    ));
  end
  a_write_back_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(load_read && write && load_bank == write_bank) && !(c2_write && c3_valid_r));
  a_write_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write |-> (c2_write ? c2_seq_r : c3_seq_r) == write_count_r);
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
`endif

endmodule
