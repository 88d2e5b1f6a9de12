module sop_ldpc_top
  import sop_ldpc_pkg::*;
#(
    parameter int HARQ_WORDS = HARQ_WORDS_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // register port
    input  logic        i_axil_awvalid,
    output logic        o_axil_awready,
    input  logic [ 7:0] i_axil_awaddr,
    input  logic [ 2:0] i_axil_awprot,
    input  logic        i_axil_wvalid,
    output logic        o_axil_wready,
    input  logic [31:0] i_axil_wdata,
    input  logic [ 3:0] i_axil_wstrb,
    output logic        o_axil_bvalid,
    input  logic        i_axil_bready,
    output logic [ 1:0] o_axil_bresp,
    input  logic        i_axil_arvalid,
    output logic        o_axil_arready,
    input  logic [ 7:0] i_axil_araddr,
    input  logic [ 2:0] i_axil_arprot,
    output logic        o_axil_rvalid,
    input  logic        i_axil_rready,
    output logic [31:0] o_axil_rdata,
    output logic [ 1:0] o_axil_rresp,

    // descriptors
    input  logic        i_job_tvalid,
    output logic        o_job_tready,
    input  logic [63:0] i_job_tdata,

    // soft bits
    input  logic        i_llr_tvalid,
    output logic        o_llr_tready,
    input  logic [63:0] i_llr_tdata,
    input  logic        i_llr_tlast,

    // results
    output logic        o_res_tvalid,
    input  logic        i_res_tready,
    output logic [63:0] o_res_tdata,
    output logic        o_res_tlast,

    output logic o_irq
);

  // combine stage
  logic                                       rcv_valid;
  logic                                       rcv_ready;
  rcv_job_t                                   rcv_job;
  logic                                       rcv_done;
  logic                                       rcv_length_error;
  logic                                       comb_start;
  logic                                       comb_new;
  logic        [     REGION_W-1:0]            comb_base;
  logic        [REGION_WORD_W-1:0]            comb_words;
  logic                                       comb_done;
  logic                                       req_valid;
  logic                                       req_ready;
  harq_req_t                                  req;

  // load stage
  logic                                       load_start;
  load_cfg_t                                  load_cfg;
  logic                                       load_done;
  logic                                       app_load_valid;
  app_load_t                                  app_load;

  // decode stage
  logic                                       dec_start;
  dec_cfg_t                                   dec_cfg;
  out_cfg_t                                   out_cfg;
  logic                                       dec_done;
  logic                                       graph_start;
  logic                                       graph_stop;
  logic                                       edge_valid;
  logic                                       edge_ready;
  edge_t                                      edge_info;
  logic                                       shift_in_valid;
  logic        [          Z_W-1:0]            shift_z;
  logic        [          Z_W-1:0]            shift_delta;
  logic        [        LANES-1:0][APP_W-1:0] shift_in_data;
  logic                                       shift_out_valid;
  logic        [        LANES-1:0][APP_W-1:0] shift_out_data;
  logic                                       lane_start;
  logic                                       lane_issue_valid;
  lane_issue_t                                lane_issue;
  logic                                       lane_write_valid;
  lane_write_t                                lane_write;
  logic        [        LANES-1:0][APP_W-1:0] lane_app_new;
  logic                                       lane_parity_valid;
  logic                                       lane_parity_ok;
  logic                                       lane_flip_valid;
  logic                                       lane_flip;

  // readout and results
  logic                                       hd_valid;
  logic                                       hd_ready;
  logic        [        LANES-1:0]            hd;
  logic                                       hd_last;
  logic        [       ITER_W-1:0]            iterations;
  logic                                       stop_met;
  logic                                       out_valid;
  logic                                       out_ready;
  logic        [             63:0]            out_data;
  logic                                       out_last;

  sop_ldpc_host #(
      .HARQ_WORDS(HARQ_WORDS)
  ) u_host (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_axil_awvalid    (i_axil_awvalid),
      .o_axil_awready    (o_axil_awready),
      .i_axil_awaddr     (i_axil_awaddr),
      .i_axil_awprot     (i_axil_awprot),
      .i_axil_wvalid     (i_axil_wvalid),
      .o_axil_wready     (o_axil_wready),
      .i_axil_wdata      (i_axil_wdata),
      .i_axil_wstrb      (i_axil_wstrb),
      .o_axil_bvalid     (o_axil_bvalid),
      .i_axil_bready     (i_axil_bready),
      .o_axil_bresp      (o_axil_bresp),
      .i_axil_arvalid    (i_axil_arvalid),
      .o_axil_arready    (o_axil_arready),
      .i_axil_araddr     (i_axil_araddr),
      .i_axil_arprot     (i_axil_arprot),
      .o_axil_rvalid     (o_axil_rvalid),
      .i_axil_rready     (i_axil_rready),
      .o_axil_rdata      (o_axil_rdata),
      .o_axil_rresp      (o_axil_rresp),
      .i_job_tvalid      (i_job_tvalid),
      .o_job_tready      (o_job_tready),
      .i_job_tdata       (i_job_tdata),
      .o_res_tvalid      (o_res_tvalid),
      .i_res_tready      (i_res_tready),
      .o_res_tdata       (o_res_tdata),
      .o_res_tlast       (o_res_tlast),
      .o_irq             (o_irq),
      .o_rcv_valid       (rcv_valid),
      .i_rcv_ready       (rcv_ready),
      .o_rcv_job         (rcv_job),
      .i_rcv_done        (rcv_done),
      .i_rcv_length_error(rcv_length_error),
      .o_comb_start      (comb_start),
      .o_comb_new        (comb_new),
      .o_comb_base       (comb_base),
      .o_comb_words      (comb_words),
      .i_comb_done       (comb_done),
      .o_load_start      (load_start),
      .o_load_cfg        (load_cfg),
      .i_load_done       (load_done),
      .o_dec_start       (dec_start),
      .o_dec_cfg         (dec_cfg),
      .o_out_cfg         (out_cfg),
      .i_dec_done        (dec_done),
      .i_out_valid       (out_valid),
      .o_out_ready       (out_ready),
      .i_out_data        (out_data),
      .i_out_last        (out_last)
  );

  sop_ldpc_ratercv u_ratercv (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_llr_tvalid  (i_llr_tvalid),
      .o_llr_tready  (o_llr_tready),
      .i_llr_tdata   (i_llr_tdata),
      .i_llr_tlast   (i_llr_tlast),
      .i_job_valid   (rcv_valid),
      .o_job_ready   (rcv_ready),
      .i_job         (rcv_job),
      .o_done        (rcv_done),
      .o_length_error(rcv_length_error),
      .o_req_valid   (req_valid),
      .i_req_ready   (req_ready),
      .o_req         (req)
  );

  sop_ldpc_harq #(
      .HARQ_WORDS(HARQ_WORDS)
  ) u_harq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_comb_start(comb_start),
      .i_comb_new  (comb_new),
      .i_comb_base (comb_base),
      .i_comb_words(comb_words),
      .i_req_valid (req_valid),
      .o_req_ready (req_ready),
      .i_req       (req),
      .o_comb_done (comb_done),
      .i_load_start(load_start),
      .i_load_cfg  (load_cfg),
      .o_load_done (load_done),
      .o_app_valid (app_load_valid),
      .o_app       (app_load)
  );

  sop_ldpc_graph u_graph (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (graph_start),
      .i_stop      (graph_stop),
      .i_cfg       (dec_cfg),
      .o_edge_valid(edge_valid),
      .i_edge_ready(edge_ready),
      .o_edge      (edge_info)
  );

  sop_ldpc_core u_core (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_dec_start        (dec_start),
      .i_dec_cfg          (dec_cfg),
      .o_dec_done         (dec_done),
      .i_load_valid       (app_load_valid),
      .i_load             (app_load),
      .o_graph_start      (graph_start),
      .o_graph_stop       (graph_stop),
      .i_edge_valid       (edge_valid),
      .o_edge_ready       (edge_ready),
      .i_edge             (edge_info),
      .o_shift_valid      (shift_in_valid),
      .o_shift_z          (shift_z),
      .o_shift_delta      (shift_delta),
      .o_shift_data       (shift_in_data),
      .i_shift_valid      (shift_out_valid),
      .i_shift_data       (shift_out_data),
      .o_lane_start       (lane_start),
      .o_lane_issue_valid (lane_issue_valid),
      .o_lane_issue       (lane_issue),
      .o_lane_write_valid (lane_write_valid),
      .o_lane_write       (lane_write),
      .i_lane_app         (lane_app_new),
      .i_lane_parity_valid(lane_parity_valid),
      .i_lane_parity_ok   (lane_parity_ok),
      .i_lane_flip_valid  (lane_flip_valid),
      .i_lane_flip        (lane_flip),
      .o_hd_valid         (hd_valid),
      .i_hd_ready         (hd_ready),
      .o_hd               (hd),
      .o_hd_last          (hd_last),
      .o_iterations       (iterations),
      .o_stop_met         (stop_met)
  );

  sop_ldpc_shift u_shift (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(shift_in_valid),
      .i_z    (shift_z),
      .i_delta(shift_delta),
      .i_data (shift_in_data),
      .o_valid(shift_out_valid),
      .o_data (shift_out_data)
  );

  sop_ldpc_lanes u_lanes (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (lane_start),
      .i_z           (dec_cfg.z),
      .i_issue_valid (lane_issue_valid),
      .i_issue       (lane_issue),
      .i_app         (shift_out_data),
      .i_write_valid (lane_write_valid),
      .i_write       (lane_write),
      .o_app_new     (lane_app_new),
      .o_parity_valid(lane_parity_valid),
      .o_parity_ok   (lane_parity_ok),
      .o_flip_valid  (lane_flip_valid),
      .o_flip        (lane_flip)
  );

  sop_ldpc_output u_output (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg_valid (dec_start),
      .i_cfg       (out_cfg),
      .i_hd_valid  (hd_valid),
      .o_hd_ready  (hd_ready),
      .i_hd        (hd),
      .i_hd_last   (hd_last),
      .i_iterations(iterations),
      .i_stop_met  (stop_met),
      .o_res_valid (out_valid),
      .i_res_ready (out_ready),
      .o_res_data  (out_data),
      .o_res_last  (out_last)
  );

endmodule
