module sop_ldpc_core_replay #(
    parameter int WIDTH   = 41,
    parameter int DEPTH   = 64,
    parameter int PTR_W   = $clog2(DEPTH),
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_push_data,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_head,
    output logic               o_empty,
    output logic [COUNT_W-1:0] o_count
);

  localparam logic [PTR_W-1:0] LAST_ROW = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] wr_ptr_nxt;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               rd_en;
  logic               rd_en_r;
  logic [  WIDTH-1:0] rd_data;
  logic               bypass_clk;
  logic [  WIDTH-1:0] bypass_r;

  // pointers and occupancy
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;
    if (i_push) begin
      wr_ptr_nxt = (wr_ptr_r == LAST_ROW) ? '0 : wr_ptr_r + 1'b1;
    end
    if (i_pop) begin
      rd_ptr_nxt = (rd_ptr_r == LAST_ROW) ? '0 : rd_ptr_r + 1'b1;
    end
    if (i_push && !i_pop) begin
      count_nxt = count_r + 1'b1;
    end else if (!i_push && i_pop) begin
      count_nxt = count_r - 1'b1;
    end
    if (i_flush) begin
      wr_ptr_nxt = '0;
      rd_ptr_nxt = '0;
      count_nxt  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      rd_en_r  <= 1'b0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
      rd_en_r  <= rd_en;
    end
  end

  // the next head is read every cycle. A push into the row that becomes the head
  // is taken from the bypass register, because the macro returns undefined data
  // when one row is read and written in the same cycle.
  assign rd_en = !(i_push && rd_ptr_nxt == wr_ptr_r);

  sop_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (i_push),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(i_push_data),
      .i_wr_mask('1),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_ptr_nxt),
      .o_rd_data(rd_data)
  );

  sop_clock_gate u_bypass_gate (
      .i_clk    (i_clk),
      .i_en     (i_push),
      .i_test_en(1'b0),
      .o_clk    (bypass_clk)
  );

  always_ff @(posedge bypass_clk) begin
    bypass_r <= i_push_data;
  end

  assign o_head  = rd_en_r ? rd_data : bypass_r;
  assign o_empty = (count_r == '0);
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> count_r < FULL_COUNT);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);
  a_flush_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !i_push && !i_pop);
  a_bypass_only_for_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rd_en |-> count_nxt == COUNT_W'(1));
`endif

endmodule
