module sop_tb_cover
  import sop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ports of sop_top
    input logic                          i_axil_awvalid,
    input logic                          i_axil_awready,
    input logic        [AXIL_ADDR_W-3:0] i_axil_aw_index,
    input logic                          i_axil_arvalid,
    input logic                          i_axil_arready,
    input logic        [AXIL_ADDR_W-3:0] i_axil_ar_index,
    input logic                          i_job_tvalid,
    input logic                          i_job_tready,
    // only the e field of a descriptor is covered
    /* verilator lint_off UNUSEDSIGNAL */
    input descriptor_t                   i_job_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          i_llr_tvalid,
    input logic                          i_llr_tready,
    input logic                          i_llr_tlast,
    input logic                          i_res_tvalid,
    input logic                          i_res_tready,
    input logic                          i_res_tlast,

    // internal signals
    input logic                         i_desc_full,
    input logic                         i_result_push,
    input result_status_e               i_result_status,
    input logic                         i_dec_start,
    input logic           [N_LOG_W-1:0] i_dec_n_log,
    input rm_mode_e                     i_dec_mode,
    input logic                         i_leaf_crc,
    input logic                         i_early_stop_nxt,
    input logic                         i_kill_valid,
    input logic           [      L-1:0] i_kill,
    input logic                         i_early_stop,
    input logic                         i_pass_valid,
    input logic           [      L-1:0] i_pass,
    input logic           [      L-1:0] i_live,
    input metric_vec_t                  i_metric
);

  logic job_fire;
  logic llr_fire;
  logic res_fire;

  // The trackers start from random values, so the reset points wait for the end
  // of the first reset.
  bit started;
  logic llr_open_r;
  logic llr_open_nxt;
  logic res_open_r;
  logic res_open_nxt;
  logic first_crc_r;
  logic first_crc_nxt;
  logic last_valid_r;
  logic last_valid_nxt;
  logic [N_LOG_W-1:0] last_n_log_r;
  logic [N_LOG_W-1:0] last_n_log_nxt;

  logic saturated;
  logic equal_pass;

  assign job_fire = i_job_tvalid && i_job_tready;
  assign llr_fire = i_llr_tvalid && i_llr_tready;
  assign res_fire = i_res_tvalid && i_res_tready;

  // packet and decode trackers
  always_comb begin
    llr_open_nxt = llr_open_r;
    if (llr_fire) begin
      llr_open_nxt = !i_llr_tlast;
    end

    res_open_nxt = res_open_r;
    if (res_fire) begin
      res_open_nxt = !i_res_tlast;
    end

    first_crc_nxt = first_crc_r;
    if (i_dec_start) begin
      first_crc_nxt = 1'b1;
    end else if (i_leaf_crc) begin
      first_crc_nxt = 1'b0;
    end

    last_valid_nxt = last_valid_r || i_dec_start;
    last_n_log_nxt = i_dec_start ? i_dec_n_log : last_n_log_r;
  end

  initial begin
    started = 1'b0;
    do @(posedge i_clk); while (!i_rst_n);
    started = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      llr_open_r   <= 1'b0;
      res_open_r   <= 1'b0;
      first_crc_r  <= 1'b0;
      last_valid_r <= 1'b0;
      last_n_log_r <= '0;
    end else begin
      llr_open_r   <= llr_open_nxt;
      res_open_r   <= res_open_nxt;
      first_crc_r  <= first_crc_nxt;
      last_valid_r <= last_valid_nxt;
      last_n_log_r <= last_n_log_nxt;
    end
  end

  // list state
  always_comb begin
    saturated = 1'b0;
    for (int l = 0; l < L; l++) begin
      if (i_live[l] && i_metric[l] == METRIC_MAX) begin
        saturated = 1'b1;
      end
    end
  end

  always_comb begin
    equal_pass = 1'b0;
    for (int a = 0; a < L; a++) begin
      for (int b = a + 1; b < L; b++) begin
        if (i_pass[a] && i_pass[b] && i_metric[a] == i_metric[b]) begin
          equal_pass = 1'b1;
        end
      end
    end
  end

  // result status
  c_status_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_push && i_result_status == ST_PASS);

  c_status_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_push && i_result_status == ST_FAIL);

  c_status_early_stop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_push && i_result_status == ST_EARLY_STOP);

  c_status_bad_desc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_push && i_result_status == ST_BAD_DESC);

  c_status_length_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_push && i_result_status == ST_LENGTH_ERR);

  // rate-matching mode at each code length
  // puncturing needs K + 24 <= 7E / 16 with E below N, which no E under 32 allows, so N = 32 has
  // no puncturing point
  c_repetition_n32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_start && i_dec_mode == RM_REPETITION && i_dec_n_log == N_LOG_W'(5));

  c_repetition_n64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_start && i_dec_mode == RM_REPETITION && i_dec_n_log == N_LOG_W'(6));

  c_repetition_n128 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_start && i_dec_mode == RM_REPETITION && i_dec_n_log == N_LOG_W'(7));

  c_repetition_n256 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_start && i_dec_mode == RM_REPETITION && i_dec_n_log == N_LOG_W'(8));

  c_repetition_n512 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_start && i_dec_mode == RM_REPETITION && i_dec_n_log == N_LOG_W'(9));

  c_puncturing_n64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_start && i_dec_mode == RM_PUNCTURING && i_dec_n_log == N_LOG_W'(6));

  c_puncturing_n128 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_start && i_dec_mode == RM_PUNCTURING && i_dec_n_log == N_LOG_W'(7));

  c_puncturing_n256 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_start && i_dec_mode == RM_PUNCTURING && i_dec_n_log == N_LOG_W'(8));

  c_puncturing_n512 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_start && i_dec_mode == RM_PUNCTURING && i_dec_n_log == N_LOG_W'(9));

  c_shortening_n32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_start && i_dec_mode == RM_SHORTENING && i_dec_n_log == N_LOG_W'(5));

  c_shortening_n64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_start && i_dec_mode == RM_SHORTENING && i_dec_n_log == N_LOG_W'(6));

  c_shortening_n128 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_start && i_dec_mode == RM_SHORTENING && i_dec_n_log == N_LOG_W'(7));

  c_shortening_n256 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_start && i_dec_mode == RM_SHORTENING && i_dec_n_log == N_LOG_W'(8));

  c_shortening_n512 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_start && i_dec_mode == RM_SHORTENING && i_dec_n_log == N_LOG_W'(9));

  // descriptors and host
  c_e_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) job_fire && i_job_tdata.e == '0);

  c_result_stall_desc_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_tvalid && !i_res_tready && i_desc_full);

  c_read_write_one_register :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_awvalid && i_axil_awready && i_axil_arvalid && i_axil_arready
      && i_axil_aw_index == i_axil_ar_index);

  // reset is the event here, so these are not disabled by it
  c_reset_in_llr_packet :
  cover property (@(posedge i_clk) started && !i_rst_n && llr_open_r);

  c_reset_in_result_packet :
  cover property (@(posedge i_clk) started && !i_rst_n && res_open_r);

  // decode
  c_n32_after_n512 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_start && i_dec_n_log == N_LOG_W'(N_LOG_MIN)
      && last_valid_r && last_n_log_r == N_LOG_W'(N_LOG_MAX));

  c_crc_leaf_kill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_kill_valid && i_kill != '0 && !i_early_stop);

  c_all_killed_first_crc_leaf :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_leaf_crc && first_crc_r && i_early_stop_nxt);

  c_metric_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) saturated);

  c_equal_metric_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pass_valid && equal_pass);

endmodule

bind sop_top sop_tb_cover u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_axil_awvalid  (i_axil_awvalid),
    .i_axil_awready  (o_axil_awready),
    .i_axil_aw_index (i_axil_awaddr[AXIL_ADDR_W-1:2]),
    .i_axil_arvalid  (i_axil_arvalid),
    .i_axil_arready  (o_axil_arready),
    .i_axil_ar_index (i_axil_araddr[AXIL_ADDR_W-1:2]),
    .i_job_tvalid    (i_job_tvalid),
    .i_job_tready    (o_job_tready),
    .i_job_tdata     (i_job_tdata),
    .i_llr_tvalid    (i_llr_tvalid),
    .i_llr_tready    (o_llr_tready),
    .i_llr_tlast     (i_llr_tlast),
    .i_res_tvalid    (o_res_tvalid),
    .i_res_tready    (i_res_tready),
    .i_res_tlast     (o_res_tlast),
    .i_desc_full     (u_host.u_seq.desc_full),
    .i_result_push   (u_host.result_push),
    .i_result_status (u_host.result_status),
    .i_dec_start     (dec_start),
    .i_dec_n_log     (dec_job.n_log),
    .i_dec_mode      (dec_job.mode),
    .i_leaf_crc      (u_crc.leaf_crc),
    .i_early_stop_nxt(u_crc.early_stop_nxt),
    .i_kill_valid    (kill_valid),
    .i_kill          (kill),
    .i_early_stop    (early_stop),
    .i_pass_valid    (u_crc.pass_valid_r),
    .i_pass          (u_crc.pass_r),
    .i_live          (live),
    .i_metric        (metric)
);
