module sop_host_seq
  import sop_pkg::*;
#(
    parameter int DESC_QUEUE_DEPTH = DESC_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic              i_job_tvalid,
    output logic              o_job_tready,
    // the reserved descriptor byte is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [WORD_W-1:0] i_job_tdata,
    /* verilator lint_on UNUSEDSIGNAL */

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
    input  logic           [   K_MAX-1:0] i_dec_payload,

    // result queue
    output logic                          o_result_push,
    output result_status_e                o_result_status,
    output logic           [     K_W-1:0] o_result_k,
    output logic           [METRIC_W-1:0] o_result_metric,
    output logic           [ CYCLE_W-1:0] o_result_cycles,
    output logic           [   TAG_W-1:0] o_result_tag,
    output logic           [   K_MAX-1:0] o_result_payload,
    input  logic                          i_result_full,

    // status
    output logic [4:0] o_desc_count,
    output logic       o_load_busy,
    output logic       o_decode_busy
);

  localparam int READY_DEPTH = 4;
  localparam int READY_COUNT_W = $clog2(READY_DEPTH + 1);
  localparam int DESC_COUNT_W = $clog2(DESC_QUEUE_DEPTH + 1);
  localparam int DESC_E_W = 16;
  localparam int CODE_W = 16;
  localparam logic [CYCLE_W-1:0] CYCLES_MAX = '1;

  typedef enum logic [3:0] {
    BUF_FREE     = 4'b0001,
    BUF_LOADING  = 4'b0010,
    BUF_LOADED   = 4'b0100,
    BUF_DECODING = 4'b1000
  } buf_state_e;

  // the reserved byte of a descriptor is not stored
  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic [RNTI_W-1:0]   rnti;
    logic [DESC_E_W-1:0] e;
    logic [K_W-1:0]      k;
  } desc_entry_t;

  typedef struct packed {
    logic             is_token;
    result_status_e   status;
    logic [BUF_W-1:0] buffer;
    job_t             job;
  } ready_entry_t;

  // ceil(log2(x)) for x >= 2
  function automatic logic [3:0] ceil_log2(input logic [CODE_W-1:0] x);
    logic [CODE_W-1:0] below;
    ceil_log2 = '0;
    below = x - 1'b1;
    for (int b = 0; b < CODE_W; b++) begin
      if (below[b]) begin
        ceil_log2 = 4'(b + 1);
      end
    end
  endfunction

  // descriptor queue
  desc_entry_t desc_in;
  desc_entry_t desc_head;
  logic desc_push;
  logic desc_pop;
  logic desc_empty;
  logic desc_full;
  logic [DESC_COUNT_W-1:0] desc_count;

  // head check and code parameters
  logic [CODE_W-1:0] head_e;
  logic [CODE_W-1:0] head_kc;
  logic [3:0] head_m;
  logic [3:0] head_n1;
  logic [3:0] head_n2;
  logic [3:0] head_n;
  logic [CODE_W-1:0] head_code_len;
  logic head_accept;
  logic head_has_packet;
  rm_mode_e head_mode;
  job_t head_job;

  // candidate in the load stage
  logic cand_valid_r;
  logic cand_valid_nxt;
  job_t cand_job_r;
  job_t cand_job_nxt;
  logic cand_accept_r;
  logic cand_accept_nxt;
  logic cand_has_packet_r;
  logic cand_has_packet_nxt;
  logic [BUF_W-1:0] cand_buf_r;
  logic [BUF_W-1:0] cand_buf_nxt;
  logic rx_cmd_r;
  logic rx_cmd_nxt;
  logic pat_cmd_r;
  logic pat_cmd_nxt;
  logic rx_seen_r;
  logic rx_seen_nxt;
  logic pat_seen_r;
  logic pat_seen_nxt;
  logic len_err_r;
  logic len_err_nxt;
  logic cand_rx_done;
  logic cand_pat_done;
  logic cand_len_err;
  logic cand_complete;
  logic dispatch;

  // buffers
  buf_state_e [NUM_BUFS-1:0] buf_state_r;
  buf_state_e [NUM_BUFS-1:0] buf_state_nxt;
  logic any_free;
  logic [BUF_W-1:0] free_buf;

  // ready queue
  ready_entry_t ready_in;
  ready_entry_t ready_head;
  logic ready_push;
  logic ready_pop;
  logic ready_empty;
  logic ready_full;
  logic [READY_COUNT_W-1:0] ready_count;
  logic ready_room;

  // decode stage
  logic dec_busy_r;
  logic dec_busy_nxt;
  logic dec_start_r;
  logic dec_start_nxt;
  logic [BUF_W-1:0] dec_buf_r;
  logic [BUF_W-1:0] dec_buf_nxt;
  job_t dec_job_r;
  job_t dec_job_nxt;
  logic [CYCLE_W-1:0] cycles_r;
  logic [CYCLE_W-1:0] cycles_nxt;
  logic start_go;
  logic token_go;
  logic dec_finish;

  // descriptor queue
  assign o_job_tready = i_rst_n && !desc_full;
  assign desc_push = i_job_tvalid && o_job_tready;

  always_comb begin
    desc_in.k    = i_job_tdata[7:0];
    desc_in.e    = i_job_tdata[31:16];
    desc_in.rnti = i_job_tdata[47:32];
    desc_in.tag  = i_job_tdata[63:48];
  end

  sop_fifo #(
      .WIDTH ($bits(desc_entry_t)),
      .DEPTH (DESC_QUEUE_DEPTH),
      .IN_RAM(1'b1)
  ) u_desc_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (desc_push),
      .i_push_data(desc_in),
      .i_pop      (desc_pop),
      .o_head     (desc_head),
      .o_empty    (desc_empty),
      .o_full     (desc_full),
      .o_count    (desc_count)
  );

  // descriptor check
  assign head_e = CODE_W'(desc_head.e);
  assign head_kc = CODE_W'(desc_head.k) + CODE_W'(CRC_LEN);
  assign head_accept = desc_head.k >= K_W'(K_MIN) && desc_head.k <= K_W'(K_MAX)
      && head_e >= head_kc && head_e <= CODE_W'(E_MAX);
  assign head_has_packet = (desc_head.e != '0);

  // code length with nmin 5 and nmax 9
  always_comb begin
    head_m  = ceil_log2(head_e);
    head_n1 = head_m;
    if ((head_e << 3) <= ((CODE_W'(9) << head_m) >> 1) && (head_kc << 4) < (head_e << 3) + head_e)
    begin
      head_n1 = head_m - 1'b1;
    end
    head_n2 = ceil_log2(head_kc) + 4'd3;

    head_n  = head_n1;
    if (head_n2 < head_n) begin
      head_n = head_n2;
    end
    if (head_n > 4'(N_LOG_MAX)) begin
      head_n = 4'(N_LOG_MAX);
    end
    if (head_n < 4'(N_LOG_MIN)) begin
      head_n = 4'(N_LOG_MIN);
    end
    head_code_len = CODE_W'(1) << head_n;

    if (head_e >= head_code_len) begin
      head_mode = RM_REPETITION;
    end else if ((head_kc << 4) <= (head_e << 3) - head_e) begin
      head_mode = RM_PUNCTURING;
    end else begin
      head_mode = RM_SHORTENING;
    end

    head_job.tag   = desc_head.tag;
    head_job.rnti  = desc_head.rnti;
    head_job.e     = desc_head.e[E_W-1:0];
    head_job.k     = desc_head.k;
    head_job.n_log = N_LOG_W'(head_n);
    head_job.mode  = head_mode;
  end

  // buffer choice
  assign any_free = (buf_state_r[0] == BUF_FREE) || (buf_state_r[1] == BUF_FREE);
  assign free_buf = (buf_state_r[0] == BUF_FREE) ? 1'b0 : 1'b1;

  // load stage completion
  assign cand_rx_done = !cand_has_packet_r || rx_seen_r || i_rx_done_valid;
  assign cand_pat_done = !cand_accept_r || pat_seen_r || i_pat_done;
  assign cand_len_err = len_err_r || (i_rx_done_valid && i_rx_done_len_err);
  assign cand_complete = cand_valid_r && !rx_cmd_r && !pat_cmd_r && cand_rx_done && cand_pat_done;

  // completion never waits for the ready queue, so room is taken at dispatch,
  // counting the entry of a candidate that completes in this cycle
  assign ready_room = cand_complete ? (ready_count < READY_COUNT_W'(READY_DEPTH - 1)) : !ready_full;
  assign dispatch = !desc_empty && (!cand_valid_r || cand_complete) && ready_room
      && (!head_accept || any_free);
  assign desc_pop = dispatch;

  always_comb begin
    cand_valid_nxt      = cand_valid_r;
    cand_job_nxt        = cand_job_r;
    cand_accept_nxt     = cand_accept_r;
    cand_has_packet_nxt = cand_has_packet_r;
    cand_buf_nxt        = cand_buf_r;
    rx_cmd_nxt          = rx_cmd_r;
    pat_cmd_nxt         = pat_cmd_r;
    rx_seen_nxt         = rx_seen_r || (cand_valid_r && i_rx_done_valid);
    pat_seen_nxt        = pat_seen_r || (cand_valid_r && i_pat_done);
    len_err_nxt         = cand_len_err;

    if (o_rx_cmd_valid && i_rx_cmd_ready) begin
      rx_cmd_nxt = 1'b0;
    end
    if (o_pat_cmd_valid && i_pat_cmd_ready) begin
      pat_cmd_nxt = 1'b0;
    end

    if (cand_complete) begin
      cand_valid_nxt = 1'b0;
    end
    if (dispatch) begin
      cand_valid_nxt      = 1'b1;
      cand_job_nxt        = head_job;
      cand_accept_nxt     = head_accept;
      cand_has_packet_nxt = head_has_packet;
      cand_buf_nxt        = free_buf;
      rx_cmd_nxt          = head_has_packet;
      pat_cmd_nxt         = head_accept;
      rx_seen_nxt         = 1'b0;
      pat_seen_nxt        = 1'b0;
      len_err_nxt         = 1'b0;
    end
  end

  // ready queue entry
  always_comb begin
    ready_in.is_token = !cand_accept_r || cand_len_err;
    ready_in.status   = cand_accept_r ? ST_LENGTH_ERR : ST_BAD_DESC;
    ready_in.buffer   = cand_buf_r;
    ready_in.job      = cand_job_r;
  end
  assign ready_push = cand_complete;

  sop_fifo #(
      .WIDTH($bits(ready_entry_t)),
      .DEPTH(READY_DEPTH)
  ) u_ready_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (ready_push),
      .i_push_data(ready_in),
      .i_pop      (ready_pop),
      .o_head     (ready_head),
      .o_empty    (ready_empty),
      .o_full     (ready_full),
      .o_count    (ready_count)
  );

  // decode start and token results
  assign start_go   = !ready_empty && !ready_head.is_token && !dec_busy_r && !i_result_full;
  assign token_go   = !ready_empty && ready_head.is_token && !dec_busy_r && !i_result_full;
  assign ready_pop  = start_go || token_go;
  assign dec_finish = dec_busy_r && i_dec_done;

  always_comb begin
    dec_busy_nxt  = dec_busy_r;
    dec_start_nxt = start_go;
    dec_buf_nxt   = dec_buf_r;
    dec_job_nxt   = dec_job_r;
    cycles_nxt    = cycles_r;
    if (dec_busy_r && cycles_r != CYCLES_MAX) begin
      cycles_nxt = cycles_r + 1'b1;
    end
    if (dec_finish) begin
      dec_busy_nxt = 1'b0;
    end
    if (start_go) begin
      dec_busy_nxt = 1'b1;
      dec_buf_nxt  = ready_head.buffer;
      dec_job_nxt  = ready_head.job;
      cycles_nxt   = '0;
    end
  end

  // buffer states
  always_comb begin
    for (int b = 0; b < NUM_BUFS; b++) begin
      buf_state_nxt[b] = buf_state_r[b];
      if (dispatch && head_accept && free_buf == BUF_W'(b)) begin
        buf_state_nxt[b] = BUF_LOADING;
      end
      if (cand_complete && cand_accept_r && cand_buf_r == BUF_W'(b)) begin
        buf_state_nxt[b] = cand_len_err ? BUF_FREE : BUF_LOADED;
      end
      if (start_go && ready_head.buffer == BUF_W'(b)) begin
        buf_state_nxt[b] = BUF_DECODING;
      end
      if (dec_finish && dec_buf_r == BUF_W'(b)) begin
        buf_state_nxt[b] = BUF_FREE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r      <= 1'b0;
      cand_accept_r     <= 1'b0;
      cand_has_packet_r <= 1'b0;
      cand_buf_r        <= '0;
      rx_cmd_r          <= 1'b0;
      pat_cmd_r         <= 1'b0;
      rx_seen_r         <= 1'b0;
      pat_seen_r        <= 1'b0;
      len_err_r         <= 1'b0;
      dec_busy_r        <= 1'b0;
      dec_start_r       <= 1'b0;
      dec_buf_r         <= '0;
      cycles_r          <= '0;
      for (int b = 0; b < NUM_BUFS; b++) begin
        buf_state_r[b] <= BUF_FREE;
      end
    end else begin
      cand_valid_r      <= cand_valid_nxt;
      cand_accept_r     <= cand_accept_nxt;
      cand_has_packet_r <= cand_has_packet_nxt;
      cand_buf_r        <= cand_buf_nxt;
      rx_cmd_r          <= rx_cmd_nxt;
      pat_cmd_r         <= pat_cmd_nxt;
      rx_seen_r         <= rx_seen_nxt;
      pat_seen_r        <= pat_seen_nxt;
      len_err_r         <= len_err_nxt;
      dec_busy_r        <= dec_busy_nxt;
      dec_start_r       <= dec_start_nxt;
      dec_buf_r         <= dec_buf_nxt;
      cycles_r          <= cycles_nxt;
      for (int b = 0; b < NUM_BUFS; b++) begin
        buf_state_r[b] <= buf_state_nxt[b];
      end
    end
  end

  // job fields are loaded before they are used
  always_ff @(posedge i_clk) begin
    cand_job_r <= cand_job_nxt;
    dec_job_r  <= dec_job_nxt;
  end

  // load commands
  assign o_rx_cmd_valid = i_rst_n && rx_cmd_r;
  assign o_rx_cmd_drop = !cand_accept_r;
  assign o_rx_cmd_buf = cand_buf_r;
  assign o_load_job = cand_job_r;
  assign o_pat_cmd_valid = i_rst_n && pat_cmd_r;
  assign o_pat_cmd_buf = cand_buf_r;

  assign o_dec_start = i_rst_n && dec_start_r;
  assign o_dec_buf = dec_buf_r;
  assign o_dec_job = dec_job_r;

  // result write
  always_comb begin
    o_result_push    = dec_finish || token_go;
    o_result_status  = ready_head.status;
    o_result_k       = ready_head.job.k;
    o_result_metric  = '0;
    o_result_cycles  = '0;
    o_result_tag     = ready_head.job.tag;
    o_result_payload = '0;
    if (dec_busy_r) begin
      o_result_status = i_dec_status;
      o_result_k      = dec_job_r.k;
      o_result_cycles = cycles_r;
      o_result_tag    = dec_job_r.tag;
      if (i_dec_status == ST_PASS) begin
        o_result_metric  = i_dec_metric;
        o_result_payload = i_dec_payload;
      end
    end
  end

  assign o_desc_count  = 5'(desc_count);
  assign o_load_busy   = cand_valid_r;
  assign o_decode_busy = dec_busy_r;

`ifndef SYNTHESIS
  a_rx_cmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rx_cmd_valid && !i_rx_cmd_ready |=> o_rx_cmd_valid && $stable(
      o_rx_cmd_drop
  ) && $stable(
      o_rx_cmd_buf
  ) && $stable(
      o_load_job
  ));
  a_pat_cmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pat_cmd_valid && !i_pat_cmd_ready |=> o_pat_cmd_valid && $stable(
      o_pat_cmd_buf
  ) && $stable(
      o_load_job
  ));
  a_rx_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rx_done_valid |-> cand_valid_r && cand_has_packet_r && !rx_cmd_r && !rx_seen_r);
  a_pat_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pat_done |-> cand_valid_r && cand_accept_r && !pat_cmd_r && !pat_seen_r);
  a_dec_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_go |-> !dec_busy_r);
  a_dec_start_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dec_start |=> !o_dec_start);
  a_dec_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_done |-> dec_busy_r && !o_dec_start);
  a_dec_job_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_busy_r |=> $stable(
      o_dec_buf
  ) && $stable(
      o_dec_job
  ));
  a_result_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result_push |-> !i_result_full);
  a_no_push_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(dec_finish && token_go));
  a_load_buffer_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cand_valid_r && cand_accept_r |-> buf_state_r[cand_buf_r] == BUF_LOADING);
  a_decode_buffer_decoding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_busy_r |-> buf_state_r[dec_buf_r] == BUF_DECODING);
  a_start_buffer_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_go |-> buf_state_r[ready_head.buffer] == BUF_LOADED);
  a_one_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(buf_state_r[0] == BUF_LOADING && buf_state_r[1] == BUF_LOADING));
  a_one_decoding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(buf_state_r[0] == BUF_DECODING && buf_state_r[1] == BUF_DECODING));
  for (genvar b = 0; b < NUM_BUFS; b++) begin : g_buf_check
    a_state_one_hot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(buf_state_r[b]));
  end
`endif

endmodule
