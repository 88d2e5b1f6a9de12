module sop_ldpc_tb_cover (
    input logic i_clk,
    input logic i_rst_n,

    // ports of sop_ldpc_top
    input logic       i_axil_awvalid,
    input logic       i_axil_awready,
    input logic       i_axil_wvalid,
    input logic       i_axil_wready,
    input logic       i_axil_arvalid,
    input logic       i_axil_arready,
    input logic [1:0] i_axil_bresp,
    input logic       i_axil_bvalid,
    input logic       i_job_tvalid,
    input logic       i_job_tready,
    input logic       i_llr_tvalid,
    input logic       i_llr_tready,
    input logic       i_llr_tlast,
    input logic       i_res_tvalid,
    input logic       i_res_tready,
    input logic [2:0] i_res_status,
    input logic       i_res_tlast,
    input logic       i_irq
);

  logic job_fire;
  logic llr_fire;
  logic res_fire;
  logic header;
  logic [2:0] status;

  // The trackers start from random values, so the points that need them wait
  // for the end of the first reset.
  bit started;
  logic job_second_r;
  logic llr_open_r;
  logic res_open_r;
  logic res_last_r;

  assign job_fire = i_job_tvalid && i_job_tready;
  assign llr_fire = i_llr_tvalid && i_llr_tready;
  assign res_fire = i_res_tvalid && i_res_tready;
  assign header   = res_fire && !res_open_r;
  assign status   = i_res_status;

  initial started = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      started <= 1'b1;
      job_second_r <= 1'b0;
      llr_open_r <= 1'b0;
      res_open_r <= 1'b0;
      res_last_r <= 1'b0;
    end else begin
      if (job_fire) job_second_r <= !job_second_r;
      if (llr_fire) llr_open_r <= !i_llr_tlast;
      if (res_fire) res_open_r <= !i_res_tlast;
      res_last_r <= res_fire && i_res_tlast;
    end
  end

  // stalls on every port
  c_job_stall :
  cover property (@(posedge i_clk) i_rst_n && i_job_tvalid && !i_job_tready);
  c_llr_stall :
  cover property (@(posedge i_clk) i_rst_n && i_llr_tvalid && !i_llr_tready);
  c_res_stall :
  cover property (@(posedge i_clk) i_rst_n && i_res_tvalid && !i_res_tready);
  c_all_stall :
  cover property (@(posedge i_clk) i_rst_n && i_job_tvalid && !i_job_tready && i_llr_tvalid &&
                  !i_llr_tready && i_res_tvalid && !i_res_tready);

  // result kinds
  c_status_pass :
  cover property (@(posedge i_clk) started && i_rst_n && header && status == 3'd0);
  c_status_fail :
  cover property (@(posedge i_clk) started && i_rst_n && header && status == 3'd1);
  c_status_bad :
  cover property (@(posedge i_clk) started && i_rst_n && header && status == 3'd2);
  c_status_length :
  cover property (@(posedge i_clk) started && i_rst_n && header && status == 3'd3);
  c_results_back_to_back :
  cover property (@(posedge i_clk) started && i_rst_n && res_last_r && header);

  // resets inside packets
  c_reset_in_job :
  cover property (@(posedge i_clk) started && !i_rst_n && job_second_r);
  c_reset_in_llr :
  cover property (@(posedge i_clk) started && !i_rst_n && llr_open_r);
  c_reset_in_result :
  cover property (@(posedge i_clk) started && !i_rst_n && res_open_r);

  // register port
  c_axil_read_with_write :
  cover property (@(posedge i_clk) i_rst_n && i_axil_awvalid && i_axil_awready && i_axil_wvalid &&
                  i_axil_wready && i_axil_arvalid && i_axil_arready);
  c_axil_address_first :
  cover property (@(posedge i_clk) i_rst_n && i_axil_awvalid && i_axil_awready && !i_axil_wvalid);
  c_axil_data_first :
  cover property (@(posedge i_clk) i_rst_n && i_axil_wvalid && i_axil_wready && !i_axil_awvalid);
  c_axil_slverr :
  cover property (@(posedge i_clk) i_rst_n && i_axil_bvalid && i_axil_bresp == 2'b10);
  c_irq :
  cover property (@(posedge i_clk) started && i_rst_n && i_irq);

endmodule
