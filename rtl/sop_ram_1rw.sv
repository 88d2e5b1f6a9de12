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
  end else begin : g_unmapped
    $error("sop_ram_1rw: no ASAP7 macro for this size");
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
