module sop_top
  import sop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // settings and status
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

    // candidate descriptors
    input  logic              i_job_tvalid,
    output logic              o_job_tready,
    input  logic [WORD_W-1:0] i_job_tdata,

    // received soft bits
    input  logic              i_llr_tvalid,
    output logic              o_llr_tready,
    input  logic [WORD_W-1:0] i_llr_tdata,
    input  logic              i_llr_tlast,

    // results
    output logic              o_res_tvalid,
    input  logic              i_res_tready,
    output logic [WORD_W-1:0] o_res_tdata,
    output logic              o_res_tlast,

    output logic o_irq
);

  // load stage
  logic rx_cmd_valid;
  logic rx_cmd_ready;
  logic rx_cmd_drop;
  logic [BUF_W-1:0] rx_cmd_buf;
  job_t load_job;
  logic rx_done_valid;
  logic rx_done_len_err;
  logic pat_cmd_valid;
  logic pat_cmd_ready;
  logic [BUF_W-1:0] pat_cmd_buf;
  logic pat_done;

  // decode start and result
  logic dec_start;
  logic [BUF_W-1:0] dec_buf;
  // the decode units take only n_log, k and rnti of the job
  /* verilator lint_off UNUSEDSIGNAL */
  job_t dec_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic dec_done;
  result_status_e dec_status;
  logic [METRIC_W-1:0] dec_metric;
  logic [K_MAX-1:0] dec_payload;

  // channel reads
  logic chan_rd_en;
  logic [BUF_W-1:0] chan_rd_buf;
  logic [CHAN_ADDR_W-1:0] chan_rd_addr;
  logic [WORD_W-1:0] chan_rd_data_lo;
  logic [WORD_W-1:0] chan_rd_data_hi;

  // leaf types in decoding order
  logic leaf_type_valid;
  leaf_type_t leaf_type_head;
  logic leaf_type_pop;

  // row pointers
  row_ptr_t row_ptr;
  logic ptr_set_valid;
  logic [N_LOG_W-1:0] ptr_set_level;

  // leaf events
  logic leaf_valid;
  llr_vec_t leaf_llr;
  leaf_type_t leaf_type;
  logic tree_done;

  // list state
  logic surv_valid;
  slot_vec_t surv_parent;
  logic [L-1:0] surv_bit;
  logic [L-1:0] live;
  metric_vec_t metric;
  slot_vec_t order;
  logic kill_valid;
  logic [L-1:0] kill;
  logic early_stop;
  logic outcome_valid;
  result_status_e outcome_status;
  logic [SLOT_W-1:0] outcome_slot;
  logic [METRIC_W-1:0] outcome_metric;

  sop_host u_host (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_axil_awvalid   (i_axil_awvalid),
      .o_axil_awready   (o_axil_awready),
      .i_axil_awaddr    (i_axil_awaddr),
      .i_axil_awprot    (i_axil_awprot),
      .i_axil_wvalid    (i_axil_wvalid),
      .o_axil_wready    (o_axil_wready),
      .i_axil_wdata     (i_axil_wdata),
      .i_axil_wstrb     (i_axil_wstrb),
      .o_axil_bvalid    (o_axil_bvalid),
      .i_axil_bready    (i_axil_bready),
      .o_axil_bresp     (o_axil_bresp),
      .i_axil_arvalid   (i_axil_arvalid),
      .o_axil_arready   (o_axil_arready),
      .i_axil_araddr    (i_axil_araddr),
      .i_axil_arprot    (i_axil_arprot),
      .o_axil_rvalid    (o_axil_rvalid),
      .i_axil_rready    (i_axil_rready),
      .o_axil_rdata     (o_axil_rdata),
      .o_axil_rresp     (o_axil_rresp),
      .i_job_tvalid     (i_job_tvalid),
      .o_job_tready     (o_job_tready),
      .i_job_tdata      (i_job_tdata),
      .o_res_tvalid     (o_res_tvalid),
      .i_res_tready     (i_res_tready),
      .o_res_tdata      (o_res_tdata),
      .o_res_tlast      (o_res_tlast),
      .o_irq            (o_irq),
      .o_rx_cmd_valid   (rx_cmd_valid),
      .i_rx_cmd_ready   (rx_cmd_ready),
      .o_rx_cmd_drop    (rx_cmd_drop),
      .o_rx_cmd_buf     (rx_cmd_buf),
      .o_load_job       (load_job),
      .i_rx_done_valid  (rx_done_valid),
      .i_rx_done_len_err(rx_done_len_err),
      .o_pat_cmd_valid  (pat_cmd_valid),
      .i_pat_cmd_ready  (pat_cmd_ready),
      .o_pat_cmd_buf    (pat_cmd_buf),
      .i_pat_done       (pat_done),
      .o_dec_start      (dec_start),
      .o_dec_buf        (dec_buf),
      .o_dec_job        (dec_job),
      .i_dec_done       (dec_done),
      .i_dec_status     (dec_status),
      .i_dec_metric     (dec_metric),
      .i_dec_payload    (dec_payload)
  );

  sop_ratercv u_ratercv (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_llr_tvalid     (i_llr_tvalid),
      .o_llr_tready     (o_llr_tready),
      .i_llr_tdata      (i_llr_tdata),
      .i_llr_tlast      (i_llr_tlast),
      .i_cmd_valid      (rx_cmd_valid),
      .o_cmd_ready      (rx_cmd_ready),
      .i_cmd_drop       (rx_cmd_drop),
      .i_cmd_buf        (rx_cmd_buf),
      .i_cmd_job        (load_job),
      .o_done_valid     (rx_done_valid),
      .o_done_len_err   (rx_done_len_err),
      .i_chan_rd_en     (chan_rd_en),
      .i_chan_rd_buf    (chan_rd_buf),
      .i_chan_rd_addr   (chan_rd_addr),
      .o_chan_rd_data_lo(chan_rd_data_lo),
      .o_chan_rd_data_hi(chan_rd_data_hi)
  );

  sop_pattern u_pattern (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cmd_valid      (pat_cmd_valid),
      .o_cmd_ready      (pat_cmd_ready),
      .i_cmd_buf        (pat_cmd_buf),
      .i_cmd_job        (load_job),
      .o_done           (pat_done),
      .i_dec_start      (dec_start),
      .i_dec_buf        (dec_buf),
      .o_leaf_type_valid(leaf_type_valid),
      .o_leaf_type      (leaf_type_head),
      .i_leaf_type_pop  (leaf_type_pop)
  );

  sop_scu u_scu (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dec_start      (dec_start),
      .i_dec_buf        (dec_buf),
      .i_dec_n_log      (dec_job.n_log),
      .i_abort          (early_stop),
      .o_chan_rd_en     (chan_rd_en),
      .o_chan_rd_buf    (chan_rd_buf),
      .o_chan_rd_addr   (chan_rd_addr),
      .i_chan_rd_data_lo(chan_rd_data_lo),
      .i_chan_rd_data_hi(chan_rd_data_hi),
      .i_leaf_type_valid(leaf_type_valid),
      .i_leaf_type      (leaf_type_head),
      .o_leaf_type_pop  (leaf_type_pop),
      .i_row_ptr        (row_ptr),
      .o_ptr_set_valid  (ptr_set_valid),
      .o_ptr_set_level  (ptr_set_level),
      .i_live           (live),
      .o_leaf_valid     (leaf_valid),
      .o_leaf_llr       (leaf_llr),
      .o_leaf_type      (leaf_type),
      .i_surv_valid     (surv_valid),
      .i_surv_bit       (surv_bit),
      .o_tree_done      (tree_done)
  );

  sop_pathmem u_pathmem (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dec_start     (dec_start),
      .i_dec_k         (dec_job.k),
      .i_ptr_set_valid (ptr_set_valid),
      .i_ptr_set_level (ptr_set_level),
      .o_row_ptr       (row_ptr),
      .i_leaf_valid    (leaf_valid),
      .i_leaf_type     (leaf_type),
      .i_surv_valid    (surv_valid),
      .i_surv_parent   (surv_parent),
      .i_surv_bit      (surv_bit),
      .i_outcome_valid (outcome_valid),
      .i_outcome_status(outcome_status),
      .i_outcome_slot  (outcome_slot),
      .i_outcome_metric(outcome_metric),
      .o_dec_done      (dec_done),
      .o_dec_status    (dec_status),
      .o_dec_metric    (dec_metric),
      .o_dec_payload   (dec_payload)
  );

  sop_select u_select (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_dec_start  (dec_start),
      .i_leaf_valid (leaf_valid),
      .i_leaf_llr   (leaf_llr),
      .i_leaf_type  (leaf_type),
      .i_kill_valid (kill_valid),
      .i_kill       (kill),
      .o_surv_valid (surv_valid),
      .o_surv_parent(surv_parent),
      .o_surv_bit   (surv_bit),
      .o_live       (live),
      .o_metric     (metric),
      .o_order      (order)
  );

  sop_crc u_crc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dec_start     (dec_start),
      .i_dec_k         (dec_job.k),
      .i_dec_rnti      (dec_job.rnti),
      .i_leaf_valid    (leaf_valid),
      .i_leaf_llr      (leaf_llr),
      .i_leaf_type     (leaf_type),
      .i_surv_valid    (surv_valid),
      .i_surv_parent   (surv_parent),
      .i_surv_bit      (surv_bit),
      .i_live          (live),
      .i_metric        (metric),
      .i_order         (order),
      .i_tree_done     (tree_done),
      .o_kill_valid    (kill_valid),
      .o_kill          (kill),
      .o_early_stop    (early_stop),
      .o_outcome_valid (outcome_valid),
      .o_outcome_status(outcome_status),
      .o_outcome_slot  (outcome_slot),
      .o_outcome_metric(outcome_metric)
  );

endmodule
