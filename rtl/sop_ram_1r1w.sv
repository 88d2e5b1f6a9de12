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
  end else begin : g_unmapped
    $error("sop_ram_1r1w: no ASAP7 macro for this size");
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
