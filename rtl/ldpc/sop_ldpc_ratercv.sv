module sop_ldpc_ratercv
  import sop_ldpc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // soft-bit stream
    input  logic        i_llr_tvalid,
    output logic        o_llr_tready,
    // bits 7:6 of every lane are ignored
    // verilator lint_off UNUSEDSIGNAL
    input  logic [63:0] i_llr_tdata,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        i_llr_tlast,

    // one job per packet
    input  logic     i_job_valid,
    output logic     o_job_ready,
    input  rcv_job_t i_job,
    output logic     o_done,
    output logic     o_length_error,

    // combine requests
    output logic      o_req_valid,
    input  logic      i_req_ready,
    output harq_req_t o_req
);

  localparam int BEAT_LANES = 8;

  // job state
  logic                                  active_r;
  logic                                  drop_r;
  logic      [      QM_W-1:0]            qm_r;
  logic      [ ROW_LEN_W-1:0]            row_len_r;
  logic      [    BEAT_W-1:0]            beats_r;
  logic                                  stream_open_r;
  logic                                  data_done_r;
  logic      [    BEAT_W-1:0]            beat_count_r;
  logic                                  length_error_r;
  logic                                  last_sent_r;
  logic                                  done_r;
  logic                                  start;

  // beats into the transposition stage
  logic                                  port_take;
  logic                                  beat_valid;
  logic                                  beat_ready;
  logic                                  beat_final;
  logic      [BEAT_LANES-1:0][LLR_W-1:0] beat;

  // runs between the stages
  logic                                  run_valid;
  logic                                  run_take;
  logic                                  run_release;
  logic      [           2:0]            run_row;
  logic      [           5:0]            run_len;
  logic                                  run_last;
  logic      [HARQ_LANES-1:0][LLR_W-1:0] run_data;

  logic                                  req_valid;
  harq_req_t                             req;

  assign start = i_job_valid && o_job_ready;
  assign o_job_ready = i_rst_n && !active_r;

  // the port stays open after the last data beat to sink a late TLAST
  assign o_llr_tready = i_rst_n && active_r && stream_open_r && (drop_r || data_done_r || beat_ready);
  assign port_take = i_llr_tvalid && o_llr_tready;

  // a TLAST before the last beat is followed by zero beats up to the packet length
  assign beat_valid = active_r && !drop_r && !data_done_r && (stream_open_r ? port_take : 1'b1);
  assign beat_final = beat_count_r == beats_r - 1'b1;

  for (genvar lane = 0; lane < BEAT_LANES; lane++) begin : g_beat
    assign beat[lane] = stream_open_r ? i_llr_tdata[8*lane+:LLR_W] : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r       <= 1'b0;
      drop_r         <= 1'b0;
      stream_open_r  <= 1'b0;
      data_done_r    <= 1'b0;
      beat_count_r   <= '0;
      length_error_r <= 1'b0;
      last_sent_r    <= 1'b0;
      done_r         <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (start) begin
        active_r       <= 1'b1;
        drop_r         <= i_job.drop;
        stream_open_r  <= 1'b1;
        data_done_r    <= 1'b0;
        beat_count_r   <= '0;
        length_error_r <= 1'b0;
        last_sent_r    <= 1'b0;
      end else if (active_r) begin
        if (beat_valid && beat_ready) begin
          beat_count_r <= beat_count_r + 1'b1;
          if (beat_final) begin
            data_done_r <= 1'b1;
          end
        end
        // the beat count stops at the packet length, so a late TLAST also misses the last beat
        if (port_take && i_llr_tlast) begin
          stream_open_r <= 1'b0;
          if (!drop_r && !beat_final) begin
            length_error_r <= 1'b1;
          end
        end
        if (req_valid && i_req_ready && req.last) begin
          last_sent_r <= 1'b1;
        end
        if (!stream_open_r && (drop_r || last_sent_r)) begin
          active_r <= 1'b0;
          done_r   <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      qm_r      <= i_job.qm;
      row_len_r <= i_job.row_len;
      beats_r   <= i_job.beats;
    end
  end

  assign o_done = done_r;
  assign o_length_error = done_r && length_error_r;

  sop_ldpc_ratercv_transpose u_transpose (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (start),
      .i_qm         (qm_r),
      .i_row_len    (row_len_r),
      .i_beat_valid (beat_valid),
      .o_beat_ready (beat_ready),
      .i_beat       (beat),
      .i_beat_final (beat_final),
      .o_run_valid  (run_valid),
      .i_run_take   (run_take),
      .i_run_release(run_release),
      .o_run_row    (run_row),
      .o_run_len    (run_len),
      .o_run_last   (run_last),
      .o_run_data   (run_data)
  );

  sop_ldpc_ratercv_request u_request (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (start),
      .i_job        (i_job),
      .i_run_valid  (run_valid),
      .o_run_take   (run_take),
      .o_run_release(run_release),
      .i_run_row    (run_row),
      .i_run_len    (run_len),
      .i_run_last   (run_last),
      .i_run_data   (run_data),
      .o_req_valid  (req_valid),
      .i_req_ready  (i_req_ready),
      .o_req        (req)
  );

  assign o_req_valid = i_rst_n && req_valid;
  assign o_req = req;

`ifndef SYNTHESIS
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));
  a_req_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_valid |-> active_r && !drop_r && !last_sent_r);
  a_beat_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_llr_tready |-> active_r);
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
  a_job_while_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !active_r);
  a_beats_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_valid && beat_ready |-> beat_count_r < beats_r);
  // the sequencer offers a job only after the previous packet is done, so a job never waits
  a_job_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |-> o_job_ready);
  a_idle_after_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> !o_req_valid && !o_done);
`endif

endmodule
