// one shared port, read data one cycle after a read
module sop_ram_1rw #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    // assertions only
    input  logic              i_rst_n,
    input  logic              i_en,
    input  logic              i_wr,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic [ WIDTH-1:0] o_rd_data
);

`ifdef SOP_ASAP7_MACROS
  if (DEPTH <= 256 && WIDTH == 32) begin : g_ram_256x32
    fakeram7_256x32 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_wr),
        .addr_in(8'(i_addr)),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end else if (DEPTH <= 512 && WIDTH == 8) begin : g_ram_512x8
    fakeram_512x8 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_wr),
        .addr_in(9'(i_addr)),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end else begin : g_tiled
    // other sizes tile one macro kind, the top address bits pick a row
    localparam int KIND = (DEPTH <= 64 && WIDTH > 64) ? 0 : (DEPTH <= 256) ? 1 : 2;
    localparam int MACRO_ADDR_W = (KIND == 0) ? 6 : (KIND == 1) ? 8 : 11;
    localparam int MACRO_W = (KIND == 0) ? 256 : (KIND == 1) ? 64 : 39;
    localparam int MACRO_DEPTH = 1 << MACRO_ADDR_W;
    localparam int TILE_COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int TILE_ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int ROW_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
    localparam int FULL_ADDR_W = MACRO_ADDR_W + ROW_W;
    localparam int PAD_W = TILE_COLS * MACRO_W;

    logic [FULL_ADDR_W-1:0]            addr;
    logic [      PAD_W-1:0]            wr_data;
    logic [      ROW_W-1:0]            rd_row_r;
    logic [  TILE_ROWS-1:0][PAD_W-1:0] rd_data;

    assign addr = FULL_ADDR_W'(i_addr);
    assign wr_data = PAD_W'(i_wr_data);

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      logic hit;

      assign hit = i_en && (TILE_ROWS == 1 || addr[FULL_ADDR_W-1:MACRO_ADDR_W] == ROW_W'(row));

      for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
        if (KIND == 0) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (hit),
              .we_in  (i_wr),
              .addr_in(addr[MACRO_ADDR_W-1:0]),
              .wd_in  (wr_data[col*MACRO_W+:MACRO_W]),
              .rd_out (rd_data[row][col*MACRO_W+:MACRO_W])
          );
        end else if (KIND == 1) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (i_clk),
              .ce_in  (hit),
              .we_in  (i_wr),
              .addr_in(addr[MACRO_ADDR_W-1:0]),
              .wd_in  (wr_data[col*MACRO_W+:MACRO_W]),
              .rd_out (rd_data[row][col*MACRO_W+:MACRO_W])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (hit),
              .we_in  (i_wr),
              .addr_in(addr[MACRO_ADDR_W-1:0]),
              .wd_in  (wr_data[col*MACRO_W+:MACRO_W]),
              .rd_out (rd_data[row][col*MACRO_W+:MACRO_W])
          );
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_row_r <= '0;
      end else if (i_en && !i_wr) begin
        rd_row_r <= addr[FULL_ADDR_W-1-:ROW_W];
      end
    end

    assign o_rd_data = rd_data[rd_row_r][WIDTH-1:0];
  end
`else
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en && i_wr) begin
      mem[i_addr] <= i_wr_data;
    end
    if (i_en && !i_wr) begin
      o_rd_data <= mem[i_addr];
    end
  end
`endif

`ifndef SYNTHESIS
  a_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> int'(i_addr) < DEPTH);
`endif

endmodule
