module sop_fifo #(
    parameter int WIDTH   = 64,
    parameter int DEPTH   = 16,
    parameter int PTR_W   = $clog2(DEPTH),
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_push_data,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_head,
    output logic               o_empty,
    output logic               o_full,
    output logic [COUNT_W-1:0] o_count
);

  localparam logic [PTR_W-1:0] LAST_ROW = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [DEPTH-1:0] row_en;
  logic [DEPTH-1:0] row_clk;
  logic [DEPTH-1:0][WIDTH-1:0] rows;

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
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // storage rows, one clock gate each
  for (genvar row = 0; row < DEPTH; row++) begin : g_row
    assign row_en[row] = i_push && (wr_ptr_r == PTR_W'(row));

    sop_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (row_en[row]),
        .i_test_en(1'b0),
        .o_clk    (row_clk[row])
    );

    logic [WIDTH-1:0] row_data;

    always_ff @(posedge row_clk[row]) begin
      row_data <= i_push_data;
    end

    assign rows[row] = row_data;
  end

  assign o_head  = rows[rd_ptr_r];
  assign o_empty = (count_r == '0);
  assign o_full  = (count_r == FULL_COUNT);
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_full |-> !i_push);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_empty |-> !i_pop);
  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL_COUNT);
  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_empty || o_full) |-> wr_ptr_r == rd_ptr_r);
`endif

endmodule
