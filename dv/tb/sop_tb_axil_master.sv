module sop_tb_axil_master
  import sop_pkg::*;
#(
    parameter int TIMEOUT = 1000
) (
    input  logic                     i_clk,
    input  longint                   i_cycle,
    output logic                     o_awvalid,
    input  logic                     i_awready,
    output logic   [AXIL_ADDR_W-1:0] o_awaddr,
    output logic                     o_wvalid,
    input  logic                     i_wready,
    output logic   [AXIL_DATA_W-1:0] o_wdata,
    output logic   [            3:0] o_wstrb,
    input  logic                     i_bvalid,
    output logic                     o_bready,
    input  logic   [            1:0] i_bresp,
    output logic                     o_arvalid,
    input  logic                     i_arready,
    output logic   [AXIL_ADDR_W-1:0] o_araddr,
    input  logic                     i_rvalid,
    output logic                     o_rready,
    input  logic   [AXIL_DATA_W-1:0] i_rdata,
    input  logic   [            1:0] i_rresp
);

  longint write_accept_cycle;
  longint read_accept_cycle;
  longint read_data_cycle;
  string failure = "";

  // copies taken on the falling edge
  logic awready_s;
  logic wready_s;
  logic bvalid_s;
  logic [1:0] bresp_s;
  logic arready_s;
  logic rvalid_s;
  logic [AXIL_DATA_W-1:0] rdata_s;
  logic [1:0] rresp_s;

  initial
    forever begin
      @(negedge i_clk);
      awready_s = i_awready;
      wready_s  = i_wready;
      bvalid_s  = i_bvalid;
      bresp_s   = i_bresp;
      arready_s = i_arready;
      rvalid_s  = i_rvalid;
      rdata_s   = i_rdata;
      rresp_s   = i_rresp;
    end

  initial begin
    o_awvalid = 1'b0;
    o_awaddr  = '0;
    o_wvalid  = 1'b0;
    o_wdata   = '0;
    o_wstrb   = '0;
    o_bready  = 1'b0;
    o_arvalid = 1'b0;
    o_araddr  = '0;
    o_rready  = 1'b0;
  end

  // A timeout returns at once and leaves its reason in failure.
  task automatic write(input logic [AXIL_ADDR_W-1:0] address, input logic [AXIL_DATA_W-1:0] data,
                       input logic [3:0] strobe, input int address_delay, input int data_delay,
                       output logic [1:0] response);
    bit address_done = 1'b0;
    bit data_done = 1'b0;
    int waited = 0;
    int elapsed = 0;
    response = 2'b11;

    if (address_delay == 0) begin
      o_awvalid <= 1'b1;
      o_awaddr  <= address;
    end
    if (data_delay == 0) begin
      o_wvalid <= 1'b1;
      o_wdata  <= data;
      o_wstrb  <= strobe;
    end
    while (!(address_done && data_done)) begin
      @(posedge i_clk);
      if (!address_done && elapsed >= address_delay && awready_s) begin
        address_done = 1'b1;
        o_awvalid <= 1'b0;
      end
      if (!data_done && elapsed >= data_delay && wready_s) begin
        data_done = 1'b1;
        o_wvalid <= 1'b0;
      end
      elapsed++;
      if (!address_done && elapsed == address_delay) begin
        o_awvalid <= 1'b1;
        o_awaddr  <= address;
      end
      if (!data_done && elapsed == data_delay) begin
        o_wvalid <= 1'b1;
        o_wdata  <= data;
        o_wstrb  <= strobe;
      end
      if (elapsed > TIMEOUT) begin
        failure = $sformatf("write to %02h not accepted", address);
        return;
      end
    end
    write_accept_cycle = i_cycle;

    o_bready <= 1'b1;
    do begin
      @(posedge i_clk);
      waited++;
      if (waited > TIMEOUT) begin
        failure = $sformatf("no write response from %02h", address);
        return;
      end
    end while (!bvalid_s);
    response = bresp_s;
    o_bready <= 1'b0;
  endtask

  task automatic read(input logic [AXIL_ADDR_W-1:0] address, output logic [AXIL_DATA_W-1:0] data,
                      output logic [1:0] response);
    int waited = 0;
    data = '0;
    response = 2'b11;

    o_arvalid <= 1'b1;
    o_araddr  <= address;
    do begin
      @(posedge i_clk);
      waited++;
      if (waited > TIMEOUT) begin
        failure = $sformatf("read of %02h not accepted", address);
        return;
      end
    end while (!arready_s);
    read_accept_cycle = i_cycle;
    o_arvalid <= 1'b0;
    o_rready  <= 1'b1;

    waited = 0;
    do begin
      @(posedge i_clk);
      waited++;
      if (waited > TIMEOUT) begin
        failure = $sformatf("no read data from %02h", address);
        return;
      end
    end while (!rvalid_s);
    read_data_cycle = i_cycle;
    data = rdata_s;
    response = rresp_s;
    o_rready <= 1'b0;
  endtask

endmodule
