module sop_fifo #(
    parameter int WIDTH   = 64,
    parameter int DEPTH   = 16,
    parameter bit IN_RAM  = 1'b0,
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
  localparam int RAM_W = 64;

  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] wr_ptr_nxt;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;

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

  if (IN_RAM) begin : g_ram
    logic             rd_en;
    logic             rd_en_r;
    logic [RAM_W-1:0] ram_wr_data;
    logic [RAM_W-1:0] ram_rd_data;
    logic             bypass_clk;
    logic [WIDTH-1:0] bypass_r;

    if (WIDTH > RAM_W) begin : g_too_wide
      $error("sop_fifo: entry wider than the macro");
    end

    // the next head is read every cycle. A push into the row that becomes the head
    // is taken from the bypass register instead, because the macro returns undefined
    // data when one row is read and written in the same cycle.
    assign rd_en = !(i_push && rd_ptr_nxt == wr_ptr_r);
    assign ram_wr_data = RAM_W'(i_push_data);

    sop_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(RAM_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_wr_en  (i_push),
        .i_wr_addr(wr_ptr_r),
        .i_wr_data(ram_wr_data),
        .i_wr_mask('1),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_ptr_nxt),
        .o_rd_data(ram_rd_data)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_en_r <= 1'b0;
      end else begin
        rd_en_r <= rd_en;
      end
    end

    sop_clock_gate u_bypass_gate (
        .i_clk    (i_clk),
        .i_en     (i_push),
        .i_test_en(1'b0),
        .o_clk    (bypass_clk)
    );

    always_ff @(posedge bypass_clk) begin
      bypass_r <= i_push_data;
    end

    assign o_head = rd_en_r ? ram_rd_data[WIDTH-1:0] : bypass_r;

    // upper macro bits are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [RAM_W-1:0] unused_rd_data;
    assign unused_rd_data = ram_rd_data;
    /* verilator lint_on UNUSEDSIGNAL */
  end else begin : g_flops
    logic [DEPTH-1:0] row_en;
    logic [DEPTH-1:0] row_clk;
    logic [DEPTH-1:0][WIDTH-1:0] rows;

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

    assign o_head = rows[rd_ptr_r];
  end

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
  if (IN_RAM) begin : g_ram_check
    a_bypass_only_for_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !g_ram.rd_en |-> i_push && count_nxt == COUNT_W'(1));
  end
`endif

endmodule
