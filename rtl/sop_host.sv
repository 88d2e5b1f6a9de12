module sop_host
  import sop_pkg::*;
#(
    parameter int DESC_QUEUE_DEPTH = DESC_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic [            2:0] i_axil_awprot,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    input  logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [            3:0] i_axil_wstrb,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    output logic [            1:0] o_axil_bresp,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic [            2:0] i_axil_arprot,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,

    input  logic              i_job_tvalid,
    output logic              o_job_tready,
    input  logic [WORD_W-1:0] i_job_tdata,

    output logic              o_res_tvalid,
    input  logic              i_res_tready,
    output logic [WORD_W-1:0] o_res_tdata,
    output logic              o_res_tlast,

    output logic o_irq,

    // load stage
    output logic             o_rx_cmd_valid,
    input  logic             i_rx_cmd_ready,
    output logic             o_rx_cmd_drop,
    output logic [BUF_W-1:0] o_rx_cmd_buf,
    output job_t             o_load_job,
    input  logic             i_rx_done_valid,
    input  logic             i_rx_done_len_err,
    output logic             o_pat_cmd_valid,
    input  logic             i_pat_cmd_ready,
    output logic [BUF_W-1:0] o_pat_cmd_buf,
    input  logic             i_pat_done,

    // decode stage
    output logic                          o_dec_start,
    output logic           [   BUF_W-1:0] o_dec_buf,
    output job_t                          o_dec_job,
    input  logic                          i_dec_done,
    input  result_status_e                i_dec_status,
    input  logic           [METRIC_W-1:0] i_dec_metric,
    input  logic           [   K_MAX-1:0] i_dec_payload
);

  result_status_e result_status;
  logic [K_W-1:0] result_k;
  logic [METRIC_W-1:0] result_metric;
  logic [CYCLE_W-1:0] result_cycles;
  logic [TAG_W-1:0] result_tag;
  logic [K_MAX-1:0] result_payload;
  logic result_push;
  logic result_full;
  logic result_pending;
  logic [4:0] desc_count;
  logic load_busy;
  logic decode_busy;

  // protection bits carry no meaning here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [5:0] unused_prot;
  assign unused_prot = {i_axil_awprot, i_axil_arprot};
  /* verilator lint_on UNUSEDSIGNAL */

  sop_host_seq #(
      .DESC_QUEUE_DEPTH(DESC_QUEUE_DEPTH)
  ) u_seq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_job_tvalid     (i_job_tvalid),
      .o_job_tready     (o_job_tready),
      .i_job_tdata      (i_job_tdata),
      .o_rx_cmd_valid   (o_rx_cmd_valid),
      .i_rx_cmd_ready   (i_rx_cmd_ready),
      .o_rx_cmd_drop    (o_rx_cmd_drop),
      .o_rx_cmd_buf     (o_rx_cmd_buf),
      .o_load_job       (o_load_job),
      .i_rx_done_valid  (i_rx_done_valid),
      .i_rx_done_len_err(i_rx_done_len_err),
      .o_pat_cmd_valid  (o_pat_cmd_valid),
      .i_pat_cmd_ready  (i_pat_cmd_ready),
      .o_pat_cmd_buf    (o_pat_cmd_buf),
      .i_pat_done       (i_pat_done),
      .o_dec_start      (o_dec_start),
      .o_dec_buf        (o_dec_buf),
      .o_dec_job        (o_dec_job),
      .i_dec_done       (i_dec_done),
      .i_dec_status     (i_dec_status),
      .i_dec_metric     (i_dec_metric),
      .i_dec_payload    (i_dec_payload),
      .o_result_push    (result_push),
      .o_result_status  (result_status),
      .o_result_k       (result_k),
      .o_result_metric  (result_metric),
      .o_result_cycles  (result_cycles),
      .o_result_tag     (result_tag),
      .o_result_payload (result_payload),
      .i_result_full    (result_full),
      .o_desc_count     (desc_count),
      .o_load_busy      (load_busy),
      .o_decode_busy    (decode_busy)
  );

  sop_host_result u_result (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_result_push   (result_push),
      .i_result_status (result_status),
      .i_result_k      (result_k),
      .i_result_metric (result_metric),
      .i_result_cycles (result_cycles),
      .i_result_tag    (result_tag),
      .i_result_payload(result_payload),
      .o_result_full   (result_full),
      .o_result_pending(result_pending),
      .o_res_tvalid    (o_res_tvalid),
      .i_res_tready    (i_res_tready),
      .o_res_tdata     (o_res_tdata),
      .o_res_tlast     (o_res_tlast)
  );

  sop_host_regs u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_axil_awvalid  (i_axil_awvalid),
      .o_axil_awready  (o_axil_awready),
      .i_axil_awaddr   (i_axil_awaddr),
      .i_axil_wvalid   (i_axil_wvalid),
      .o_axil_wready   (o_axil_wready),
      .i_axil_wdata    (i_axil_wdata),
      .i_axil_wstrb    (i_axil_wstrb),
      .o_axil_bvalid   (o_axil_bvalid),
      .i_axil_bready   (i_axil_bready),
      .o_axil_bresp    (o_axil_bresp),
      .i_axil_arvalid  (i_axil_arvalid),
      .o_axil_arready  (o_axil_arready),
      .i_axil_araddr   (i_axil_araddr),
      .o_axil_rvalid   (o_axil_rvalid),
      .i_axil_rready   (i_axil_rready),
      .o_axil_rdata    (o_axil_rdata),
      .o_axil_rresp    (o_axil_rresp),
      .i_result_valid  (result_push),
      .i_result_status (result_status),
      .i_result_tag    (result_tag),
      .i_desc_count    (desc_count),
      .i_load_busy     (load_busy),
      .i_decode_busy   (decode_busy),
      .i_result_pending(result_pending),
      .o_irq           (o_irq)
  );

`ifndef SYNTHESIS
  a_job_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_job_tready && !o_res_tvalid
      && !o_axil_awready && !o_axil_wready && !o_axil_arready && !o_axil_bvalid
      && !o_axil_rvalid && !o_rx_cmd_valid && !o_pat_cmd_valid && !o_dec_start);

  // An accepted descriptor without a result is in the descriptor queue, the load slot or
  // the ready queue (four together), or one of three among the decode stage, the result
  // queue and a header that has left the result queue.
  localparam int PENDING_MAX = DESC_QUEUE_DEPTH + 7;
  localparam int PENDING_W = $clog2(PENDING_MAX + 1);
  localparam int PENDING_DEPTH = 2 ** PENDING_W;
  localparam int PENDING_COUNT_W = PENDING_W + 1;

  // tags of accepted descriptors without a result, oldest first
  logic [PENDING_DEPTH-1:0][TAG_W-1:0] pending_tag_r;
  logic [PENDING_W-1:0] pending_wr_r;
  logic [PENDING_W-1:0] pending_rd_r;
  logic [PENDING_COUNT_W-1:0] pending_count_r;
  logic res_header_next_r;
  logic job_accept;
  logic header_sent;
  // only the tags are compared
  /* verilator lint_off UNUSEDSIGNAL */
  descriptor_t job_descriptor;
  result_header_t res_header;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job_accept = i_job_tvalid && o_job_tready;
  assign header_sent = o_res_tvalid && i_res_tready && res_header_next_r;
  assign job_descriptor = descriptor_t'(i_job_tdata);
  assign res_header = result_header_t'(o_res_tdata);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_wr_r      <= '0;
      pending_rd_r      <= '0;
      pending_count_r   <= '0;
      res_header_next_r <= 1'b1;
    end else begin
      if (job_accept) begin
        pending_tag_r[pending_wr_r] <= job_descriptor.tag;
        pending_wr_r <= pending_wr_r + 1'b1;
      end
      if (header_sent) begin
        pending_rd_r <= pending_rd_r + 1'b1;
      end
      pending_count_r <= pending_count_r + PENDING_COUNT_W'(job_accept)
          - PENDING_COUNT_W'(header_sent);
      if (o_res_tvalid && i_res_tready) begin
        res_header_next_r <= o_res_tlast;
      end
    end
  end

  a_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) header_sent |-> pending_count_r != '0);
  a_result_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      header_sent |-> res_header.tag == pending_tag_r[pending_rd_r]);
  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_count_r <= PENDING_COUNT_W'(PENDING_MAX));
`endif

endmodule
