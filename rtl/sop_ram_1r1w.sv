// one read port and one write port, read data one cycle after the read enable
module sop_ram_1r1w #(
    parameter int DEPTH  = 32,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    // assertions only
    input  logic              i_rst_n,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic [ WIDTH-1:0] i_wr_mask,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

`ifdef SOP_ASAP7_MACROS
  if (DEPTH <= 64 && WIDTH == 64) begin : g_regfile_64x64
    logic [5:0] wr_addr;
    logic [5:0] rd_addr;

    assign wr_addr = 6'(i_wr_addr);
    assign rd_addr = 6'(i_rd_addr);

    fakeregfile_64x64 u_macro (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_rd_en),
        .raddr_in (rd_addr),
        .rdata_out(o_rd_data),
        .wen_in   (i_wr_en),
        .waddr_in (wr_addr),
        .wdata_in (i_wr_data),
        .wmask_in (i_wr_mask)
    );
  end else begin : g_tiled
    // wide or deep memories tile register-file macros, the top address bits pick a row
    localparam int MACRO_ADDR_W = (DEPTH <= 64) ? 6 : 7;
    localparam int MACRO_DEPTH = 1 << MACRO_ADDR_W;
    localparam int TILE_COLS = (WIDTH + 63) / 64;
    localparam int TILE_ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int ROW_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
    localparam int FULL_ADDR_W = MACRO_ADDR_W + ROW_W;
    localparam int PAD_W = TILE_COLS * 64;

    logic [FULL_ADDR_W-1:0]            wr_addr;
    logic [FULL_ADDR_W-1:0]            rd_addr;
    logic [      PAD_W-1:0]            wr_data;
    logic [      PAD_W-1:0]            wr_mask;
    logic [      ROW_W-1:0]            rd_row_r;
    logic [  TILE_ROWS-1:0][PAD_W-1:0] rd_data;

    assign wr_addr = FULL_ADDR_W'(i_wr_addr);
    assign rd_addr = FULL_ADDR_W'(i_rd_addr);
    assign wr_data = PAD_W'(i_wr_data);
    assign wr_mask = PAD_W'(i_wr_mask);

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      logic wr_hit;
      logic rd_hit;

      assign wr_hit = i_wr_en && (TILE_ROWS == 1 || wr_addr[FULL_ADDR_W-1:MACRO_ADDR_W] == ROW_W'(row));
      assign rd_hit = i_rd_en && (TILE_ROWS == 1 || rd_addr[FULL_ADDR_W-1:MACRO_ADDR_W] == ROW_W'(row));

      for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
        if (MACRO_ADDR_W == 6) begin : g_64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (rd_hit),
              .raddr_in (rd_addr[MACRO_ADDR_W-1:0]),
              .rdata_out(rd_data[row][col*64+:64]),
              .wen_in   (wr_hit),
              .waddr_in (wr_addr[MACRO_ADDR_W-1:0]),
              .wdata_in (wr_data[col*64+:64]),
              .wmask_in (wr_mask[col*64+:64])
          );
        end else begin : g_128
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (rd_hit),
              .raddr_in (rd_addr[MACRO_ADDR_W-1:0]),
              .rdata_out(rd_data[row][col*64+:64]),
              .wen_in   (wr_hit),
              .waddr_in (wr_addr[MACRO_ADDR_W-1:0]),
              .wdata_in (wr_data[col*64+:64]),
              .wmask_in (wr_mask[col*64+:64])
          );
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_row_r <= '0;
      end else if (i_rd_en) begin
        rd_row_r <= rd_addr[FULL_ADDR_W-1-:ROW_W];
      end
    end

    assign o_rd_data = rd_data[rd_row_r][WIDTH-1:0];
  end
`else
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem[i_wr_addr] <= (mem[i_wr_addr] & ~i_wr_mask) | (i_wr_data & i_wr_mask);
    end
    if (i_rd_en) begin
      o_rd_data <= mem[i_rd_addr];
    end
  end
`endif

`ifndef SYNTHESIS
  // read and write of one address in one cycle return undefined data in the macro
  a_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wr_en && i_rd_en && i_wr_addr == i_rd_addr));
  a_wr_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> int'(i_wr_addr) < DEPTH);
  a_rd_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> int'(i_rd_addr) < DEPTH);
`endif

endmodule
