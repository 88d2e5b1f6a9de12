module host_order_formal
  import sop_pkg::*;
#(
    parameter int DESC_QUEUE_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_axil_awvalid,
    input logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input logic [            2:0] i_axil_awprot,
    input logic                   i_axil_wvalid,
    input logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input logic [            3:0] i_axil_wstrb,
    input logic                   i_axil_bready,
    input logic                   i_axil_arvalid,
    input logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input logic [            2:0] i_axil_arprot,
    input logic                   i_axil_rready,

    input logic              i_job_tvalid,
    input logic [WORD_W-1:0] i_job_tdata,
    input logic              i_res_tready,

    input logic                          i_rx_cmd_ready,
    input logic                          i_rx_done_valid,
    input logic                          i_rx_done_len_err,
    input logic                          i_pat_cmd_ready,
    input logic                          i_pat_done,
    input logic                          i_dec_done,
    input result_status_e                i_dec_status,
    input logic           [METRIC_W-1:0] i_dec_metric,
    input logic           [   K_MAX-1:0] i_dec_payload,

    input logic i_drain
);

  // Descriptor queue, load slot and ready queue (four together), and three more among
  // the decode stage, the result queue and a header that has left the result queue.
  localparam int READY_DEPTH = 4;
  localparam int CAPACITY = DESC_QUEUE_DEPTH + READY_DEPTH + 3;
  localparam int SEQ_W = $clog2(CAPACITY) + 1;
  localparam int COUNT_W = $clog2(CAPACITY + 1) + 1;
  // while draining, the next header follows within this many cycles
  localparam int DRAIN_GAP = 8;
  localparam int DRAIN_W = $clog2(DRAIN_GAP + 2);

  logic [WORD_W-1:0] job_tdata;
  logic job_tready;
  logic res_tvalid;
  logic [WORD_W-1:0] res_tdata;
  logic res_tlast;
  logic rx_cmd_valid;
  logic pat_cmd_valid;
  logic dec_start;

  // outputs the checks do not look at
  /* verilator lint_off UNUSEDSIGNAL */
  logic axil_awready;
  logic axil_wready;
  logic axil_bvalid;
  logic [1:0] axil_bresp;
  logic axil_arready;
  logic axil_rvalid;
  logic [AXIL_DATA_W-1:0] axil_rdata;
  logic [1:0] axil_rresp;
  logic irq;
  logic rx_cmd_drop;
  logic [BUF_W-1:0] rx_cmd_buf;
  job_t load_job;
  logic [BUF_W-1:0] pat_cmd_buf;
  logic [BUF_W-1:0] dec_buf;
  job_t dec_job;
  /* verilator lint_on UNUSEDSIGNAL */

  // sequence numbers in the tag field
  logic [SEQ_W-1:0] accepted_r;
  logic [SEQ_W-1:0] emitted_r;
  logic [COUNT_W-1:0] outstanding_r;
  logic [COUNT_W-1:0] outstanding_nxt;
  logic header_next_r;
  logic job_accept;
  logic header_sent;
  result_header_t header;

  // load and decode stages
  logic rx_pending_r;
  logic pat_pending_r;
  logic dec_pending_r;

  // checks, registered so that they hold between clock edges
  logic unexpected_r;
  logic out_of_order_r;
  logic drain_r;
  logic [DRAIN_W-1:0] drain_wait_r;

  assign job_tdata = {TAG_W'(accepted_r), i_job_tdata[WORD_W-TAG_W-1:0]};

  sop_host #(
      .DESC_QUEUE_DEPTH(DESC_QUEUE_DEPTH)
  ) u_host (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_axil_awvalid   (i_axil_awvalid),
      .o_axil_awready   (axil_awready),
      .i_axil_awaddr    (i_axil_awaddr),
      .i_axil_awprot    (i_axil_awprot),
      .i_axil_wvalid    (i_axil_wvalid),
      .o_axil_wready    (axil_wready),
      .i_axil_wdata     (i_axil_wdata),
      .i_axil_wstrb     (i_axil_wstrb),
      .o_axil_bvalid    (axil_bvalid),
      .i_axil_bready    (i_axil_bready),
      .o_axil_bresp     (axil_bresp),
      .i_axil_arvalid   (i_axil_arvalid),
      .o_axil_arready   (axil_arready),
      .i_axil_araddr    (i_axil_araddr),
      .i_axil_arprot    (i_axil_arprot),
      .o_axil_rvalid    (axil_rvalid),
      .i_axil_rready    (i_axil_rready),
      .o_axil_rdata     (axil_rdata),
      .o_axil_rresp     (axil_rresp),
      .i_job_tvalid     (i_job_tvalid),
      .o_job_tready     (job_tready),
      .i_job_tdata      (job_tdata),
      .o_res_tvalid     (res_tvalid),
      .i_res_tready     (i_res_tready),
      .o_res_tdata      (res_tdata),
      .o_res_tlast      (res_tlast),
      .o_irq            (irq),
      .o_rx_cmd_valid   (rx_cmd_valid),
      .i_rx_cmd_ready   (i_rx_cmd_ready),
      .o_rx_cmd_drop    (rx_cmd_drop),
      .o_rx_cmd_buf     (rx_cmd_buf),
      .o_load_job       (load_job),
      .i_rx_done_valid  (i_rx_done_valid),
      .i_rx_done_len_err(i_rx_done_len_err),
      .o_pat_cmd_valid  (pat_cmd_valid),
      .i_pat_cmd_ready  (i_pat_cmd_ready),
      .o_pat_cmd_buf    (pat_cmd_buf),
      .i_pat_done       (i_pat_done),
      .o_dec_start      (dec_start),
      .o_dec_buf        (dec_buf),
      .o_dec_job        (dec_job),
      .i_dec_done       (i_dec_done),
      .i_dec_status     (i_dec_status),
      .i_dec_metric     (i_dec_metric),
      .i_dec_payload    (i_dec_payload)
  );

  // result beats
  assign job_accept = i_job_tvalid && job_tready;
  assign header_sent = res_tvalid && i_res_tready && header_next_r;
  assign header = result_header_t'(res_tdata);

  always_comb begin
    outstanding_nxt = outstanding_r;
    if (job_accept && !header_sent) begin
      outstanding_nxt = outstanding_r + COUNT_W'(1);
    end else if (!job_accept && header_sent) begin
      outstanding_nxt = outstanding_r - COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r     <= '0;
      emitted_r      <= '0;
      outstanding_r  <= '0;
      header_next_r  <= 1'b1;
      rx_pending_r   <= 1'b0;
      pat_pending_r  <= 1'b0;
      dec_pending_r  <= 1'b0;
      unexpected_r   <= 1'b0;
      out_of_order_r <= 1'b0;
      drain_r        <= 1'b0;
      drain_wait_r   <= '0;
    end else begin
      if (job_accept) begin
        accepted_r <= accepted_r + SEQ_W'(1);
      end
      if (header_sent) begin
        emitted_r <= emitted_r + SEQ_W'(1);
      end
      outstanding_r <= outstanding_nxt;
      if (res_tvalid && i_res_tready) begin
        header_next_r <= res_tlast;
      end

      rx_pending_r   <= (rx_pending_r && !i_rx_done_valid) || (rx_cmd_valid && i_rx_cmd_ready);
      pat_pending_r  <= (pat_pending_r && !i_pat_done) || (pat_cmd_valid && i_pat_cmd_ready);
      dec_pending_r  <= (dec_pending_r && !i_dec_done) || dec_start;

      unexpected_r   <= header_sent && outstanding_r == '0;
      out_of_order_r <= header_sent && header.tag != TAG_W'(emitted_r);
      drain_r        <= drain_r || i_drain;
      if (!drain_r || outstanding_r == '0 || header_sent) begin
        drain_wait_r <= '0;
      end else if (drain_wait_r <= DRAIN_W'(DRAIN_GAP)) begin
        drain_wait_r <= drain_wait_r + DRAIN_W'(1);
      end
    end
  end

  // Queue invariant for the induction. It names the storage of sop_host and requires the
  // tags held there to be consecutive, oldest first, and the control state to match what
  // the load and decode stages were told.
  localparam int DESC_TAG_LSB = K_W + 16 + RNTI_W;
  localparam int DESC_PTR_W = $clog2(DESC_QUEUE_DEPTH);
  localparam int DESC_COUNT_W = $clog2(DESC_QUEUE_DEPTH + 1);
  localparam int READY_TAG_LSB = $bits(job_t) - TAG_W;
  localparam int READY_BUFFER_BIT = $bits(job_t);
  localparam int READY_TOKEN_BIT = $bits(job_t) + BUF_W + 3;
  localparam int READY_PTR_W = $clog2(READY_DEPTH);
  localparam int READY_COUNT_W = $clog2(READY_DEPTH + 1);
  localparam int RESULT_TAG_LSB = K_MAX;
  localparam int RESULT_PTR_W = $clog2(RESULT_DEPTH);
  localparam int RESULT_COUNT_W = $clog2(RESULT_DEPTH + 1);
  localparam int BEAT_W = 2;

  // storage under proof
  logic [DESC_QUEUE_DEPTH-1:0][TAG_W-1:0] desc_tags;
  logic [TAG_W-1:0] desc_head_tag;
  logic [DESC_PTR_W-1:0] desc_rd;
  logic [DESC_PTR_W-1:0] desc_wr;
  logic [DESC_COUNT_W-1:0] desc_count;
  logic cand_valid;
  logic cand_accept;
  logic [BUF_W-1:0] cand_buf;
  logic [TAG_W-1:0] cand_tag;
  logic [READY_DEPTH-1:0][TAG_W-1:0] ready_tags;
  logic [READY_DEPTH-1:0] ready_tokens;
  logic [READY_DEPTH-1:0][BUF_W-1:0] ready_bufs;
  logic [READY_PTR_W-1:0] ready_rd;
  logic [READY_PTR_W-1:0] ready_wr;
  logic [READY_COUNT_W-1:0] ready_count;
  logic dec_busy;
  logic [BUF_W-1:0] dec_buf_held;
  logic [TAG_W-1:0] dec_tag;
  logic [RESULT_DEPTH-1:0][TAG_W-1:0] result_tags;
  logic [RESULT_PTR_W-1:0] result_rd;
  logic [RESULT_PTR_W-1:0] result_wr;
  logic [RESULT_COUNT_W-1:0] result_count;
  logic out_valid;
  logic out_last;
  logic [BEAT_W-1:0] out_beat;
  logic [BEAT_W-1:0] last_beat;

  for (genvar r = 0; r < DESC_QUEUE_DEPTH; r++) begin : g_desc_rows
    assign desc_tags[r] = u_host.u_seq.u_desc_queue.g_ram.u_ram.mem[r][DESC_TAG_LSB+:TAG_W];
  end

  for (genvar r = 0; r < READY_DEPTH; r++) begin : g_ready_rows
    assign ready_tags[r]   = u_host.u_seq.u_ready_queue.g_flops.rows[r][READY_TAG_LSB+:TAG_W];
    assign ready_tokens[r] = u_host.u_seq.u_ready_queue.g_flops.rows[r][READY_TOKEN_BIT];
    assign ready_bufs[r]   = u_host.u_seq.u_ready_queue.g_flops.rows[r][READY_BUFFER_BIT];
  end

  for (genvar r = 0; r < RESULT_DEPTH; r++) begin : g_result_rows
    assign result_tags[r] = u_host.u_result.u_result_queue.g_flops.rows[r][RESULT_TAG_LSB+:TAG_W];
  end

  assign desc_head_tag = u_host.u_seq.desc_head.tag;
  assign desc_rd = u_host.u_seq.u_desc_queue.rd_ptr_r;
  assign desc_wr = u_host.u_seq.u_desc_queue.wr_ptr_r;
  assign desc_count = u_host.u_seq.u_desc_queue.count_r;
  assign cand_valid = u_host.u_seq.cand_valid_r;
  assign cand_accept = u_host.u_seq.cand_accept_r;
  assign cand_buf = u_host.u_seq.cand_buf_r;
  assign cand_tag = u_host.u_seq.cand_job_r.tag;
  assign ready_rd = u_host.u_seq.u_ready_queue.rd_ptr_r;
  assign ready_wr = u_host.u_seq.u_ready_queue.wr_ptr_r;
  assign ready_count = u_host.u_seq.u_ready_queue.count_r;
  assign dec_busy = u_host.u_seq.dec_busy_r;
  assign dec_buf_held = u_host.u_seq.dec_buf_r;
  assign dec_tag = u_host.u_seq.dec_job_r.tag;
  assign result_rd = u_host.u_result.u_result_queue.rd_ptr_r;
  assign result_wr = u_host.u_result.u_result_queue.wr_ptr_r;
  assign result_count = u_host.u_result.u_result_queue.count_r;
  assign out_valid = u_host.u_result.out_valid_r;
  assign out_last = u_host.u_result.out_last_r;
  assign out_beat = u_host.u_result.beat_r;
  assign last_beat = u_host.u_result.last_beat;

  logic [SEQ_W-1:0] next_seq;
  logic header_waiting;
  logic header_popped;
  logic tags_ok;
  logic queues_ok;
  logic formatter_ok;
  logic buffers_ok;
  logic stages_ok;

  assign header_waiting = out_valid && header_next_r;
  assign header_popped  = header_waiting && out_beat == '0;

  // output register, result queue, decode, ready queue, load slot, descriptor queue
  always_comb begin
    logic [SEQ_W-1:0] seq;
    tags_ok = !header_waiting || header.tag == TAG_W'(emitted_r);

    if (out_beat == '0) begin
      seq = emitted_r + SEQ_W'(header_popped);
    end else begin
      seq = header_waiting ? emitted_r : emitted_r - SEQ_W'(1);
    end
    for (int i = 0; i < RESULT_DEPTH; i++) begin
      if (i < int'(result_count)) begin
        tags_ok &= result_tags[RESULT_PTR_W'(result_rd+RESULT_PTR_W'(i))] == TAG_W'(seq);
        seq = seq + SEQ_W'(1);
      end
    end

    if (dec_busy) begin
      tags_ok &= dec_tag == TAG_W'(seq);
      seq = seq + SEQ_W'(1);
    end

    for (int i = 0; i < READY_DEPTH; i++) begin
      if (i < int'(ready_count)) begin
        tags_ok &= ready_tags[READY_PTR_W'(ready_rd+READY_PTR_W'(i))] == TAG_W'(seq);
        seq = seq + SEQ_W'(1);
      end
    end

    if (cand_valid) begin
      tags_ok &= cand_tag == TAG_W'(seq);
      seq = seq + SEQ_W'(1);
    end

    tags_ok &= desc_count == '0 || desc_head_tag == TAG_W'(seq);
    for (int i = 0; i < DESC_QUEUE_DEPTH; i++) begin
      if (i < int'(desc_count)) begin
        tags_ok &= desc_tags[DESC_PTR_W'(desc_rd+DESC_PTR_W'(i))] == TAG_W'(seq);
        seq = seq + SEQ_W'(1);
      end
    end
    next_seq = seq;
  end

  // occupancy and pointers
  assign queues_ok = int'(desc_count) <= DESC_QUEUE_DEPTH
      && desc_wr == DESC_PTR_W'(desc_rd + desc_count)
      && int'(ready_count) + int'(cand_valid) <= READY_DEPTH
      && ready_wr == READY_PTR_W'(ready_rd + ready_count)
      && int'(result_count) <= RESULT_DEPTH
      && result_wr == RESULT_PTR_W'(result_rd + result_count)
      && (!dec_busy || int'(result_count) < RESULT_DEPTH);

  // the output register holds a header, a payload beat or nothing
  logic holds_header;
  logic holds_payload;

  assign holds_header = (out_beat == '0 && out_last) || (out_beat == 2'd1 && !out_last);
  assign holds_payload = (out_beat == '0 && out_last) || (out_beat >= 2'd2 && !out_last);
  assign formatter_ok = (result_count != '0 || out_beat == '0)
      && (result_count == '0 || out_beat <= last_beat)
      && (out_valid || header_next_r == (out_beat == '0))
      && (!out_valid || (header_next_r ? holds_header : holds_payload));

  // every buffer is free or held by exactly the stage its state names
  always_comb begin
    int   loaded;
    logic loading;
    logic decoding;
    buffers_ok = 1'b1;
    for (int b = 0; b < NUM_BUFS; b++) begin
      loading  = cand_valid && cand_accept && cand_buf == BUF_W'(b);
      decoding = dec_busy && dec_buf_held == BUF_W'(b);
      loaded   = 0;
      for (int i = 0; i < READY_DEPTH; i++) begin
        if (i < int'(ready_count) && !ready_tokens[READY_PTR_W'(ready_rd+READY_PTR_W'(i))]
            && ready_bufs[READY_PTR_W'(ready_rd+READY_PTR_W'(i))] == BUF_W'(b)) begin
          loaded++;
        end
      end
      if (u_host.u_seq.buf_state_r[b] != (loading ? 4'b0010 : decoding ? 4'b1000 :
          loaded != 0 ? 4'b0100 : 4'b0001) || int'(loading) + int'(decoding) + loaded > 1) begin
        buffers_ok = 1'b0;
      end
    end
  end

  // what the load and decode stages may still answer
  assign stages_ok = rx_pending_r == (cand_valid && u_host.u_seq.cand_has_packet_r
      && !u_host.u_seq.rx_cmd_r && !u_host.u_seq.rx_seen_r)
      && pat_pending_r == (cand_valid && cand_accept && !u_host.u_seq.pat_cmd_r
      && !u_host.u_seq.pat_seen_r)
      && dec_pending_r == (dec_busy && !u_host.u_seq.dec_start_r)
      && (!u_host.u_seq.dec_start_r || dec_busy)
      && (!u_host.u_seq.rx_cmd_r || (cand_valid && u_host.u_seq.cand_has_packet_r
      && !u_host.u_seq.rx_seen_r))
      && (!u_host.u_seq.pat_cmd_r || (cand_valid && cand_accept && !u_host.u_seq.pat_seen_r));

`ifdef FORMAL
  // the solver starts every trace in reset from this initial value
  /* verilator lint_off PROCASSINIT */
  logic init_r = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // load and decode stages answer only what they were given, after any delay
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume (!i_rx_done_valid || rx_pending_r);
    assume (!i_pat_done || pat_pending_r);
    assume (!i_dec_done || dec_pending_r);
    assume (i_dec_status == ST_PASS || i_dec_status == ST_FAIL || i_dec_status == ST_EARLY_STOP);
  end

  // once draining, no new job arrives and every stage answers at once
  always_comb begin
    if (drain_r) begin
      assume (i_rst_n);
      assume (!i_job_tvalid);
      assume (i_rx_cmd_ready && i_pat_cmd_ready && i_res_tready);
      assume (i_rx_done_valid == rx_pending_r);
      assume (i_pat_done == pat_pending_r);
      assume (i_dec_done == dec_pending_r);
    end
  end

  // a rejected descriptor without a packet and its result
  descriptor_t job_descriptor;
  logic [SEQ_W-1:0] no_packet_seq_r;
  logic no_packet_r;
  logic sent_r;
  result_header_t sent_header_r;

  assign job_descriptor = descriptor_t'(job_tdata);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      no_packet_r <= 1'b0;
      sent_r      <= 1'b0;
    end else begin
      if (job_accept && job_descriptor.e == '0) begin
        no_packet_r     <= 1'b1;
        no_packet_seq_r <= accepted_r;
      end
      sent_r <= header_sent;
      sent_header_r <= header;
    end
  end

  always_comb begin
    if (!init_r) begin
      cover (sent_r && sent_header_r.status == ST_PASS);
      cover (sent_r && sent_header_r.status == ST_LENGTH_ERR);
      cover (sent_r && sent_header_r.status == ST_BAD_DESC && no_packet_r
          && sent_header_r.tag == TAG_W'(no_packet_seq_r));
      cover (outstanding_r == COUNT_W'(CAPACITY));
      cover (drain_r && sent_r && outstanding_r != '0);
    end
  end

  always_comb begin
    if (!init_r) begin
      assert (!unexpected_r);
      assert (!out_of_order_r);
      assert (outstanding_r <= COUNT_W'(CAPACITY));
      assert (outstanding_r == COUNT_W'(accepted_r - emitted_r));
      assert (drain_wait_r <= DRAIN_W'(DRAIN_GAP));
      assert (tags_ok);
      assert (next_seq == accepted_r);
      assert (queues_ok);
      assert (formatter_ok);
      assert (stages_ok);
      assert (buffers_ok);
    end
  end
`endif

endmodule
