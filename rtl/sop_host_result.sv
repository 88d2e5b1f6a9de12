module sop_host_result
  import sop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                          i_result_push,
    input  result_status_e                i_result_status,
    input  logic           [     K_W-1:0] i_result_k,
    input  logic           [METRIC_W-1:0] i_result_metric,
    input  logic           [ CYCLE_W-1:0] i_result_cycles,
    input  logic           [   TAG_W-1:0] i_result_tag,
    input  logic           [   K_MAX-1:0] i_result_payload,
    output logic                          o_result_full,
    output logic                          o_result_pending,

    output logic              o_res_tvalid,
    input  logic              i_res_tready,
    output logic [WORD_W-1:0] o_res_tdata,
    output logic              o_res_tlast
);

  localparam int BEAT_W = $clog2(PAYLOAD_BEATS_MAX + 1);
  localparam int WORD_SLOTS = 2 ** BEAT_W;
  localparam int PAYLOAD_W = WORD_SLOTS * WORD_W;
  localparam int LANE_W = $clog2(WORD_W);
  localparam int COUNT_W = $clog2(RESULT_DEPTH + 1);

  typedef struct packed {
    result_status_e      status;
    logic [K_W-1:0]      k;
    logic [METRIC_W-1:0] metric;
    logic [CYCLE_W-1:0]  cycles;
    logic [TAG_W-1:0]    tag;
    logic [K_MAX-1:0]    payload;
  } result_entry_t;

  result_entry_t result_in;
  result_entry_t result_head;
  logic result_empty;
  logic [COUNT_W-1:0] result_count;
  logic result_pop;

  logic [BEAT_W-1:0] beat_r;
  logic [BEAT_W-1:0] beat_nxt;
  logic out_valid_r;
  logic out_valid_nxt;
  logic [WORD_W-1:0] out_data_r;
  logic [WORD_W-1:0] out_data_nxt;
  logic out_last_r;
  logic out_last_nxt;

  result_header_t header;
  logic [BEAT_W-1:0] last_beat;
  logic [WORD_SLOTS-1:0][WORD_W-1:0] payload_words;
  logic [BEAT_W-1:0] word_index;
  logic [WORD_W-1:0] payload_word;
  logic [K_W-1:0] bits_left;
  logic [WORD_W-1:0] payload_mask;
  logic load;

  always_comb begin
    result_in.status  = i_result_status;
    result_in.k       = i_result_k;
    result_in.metric  = i_result_metric;
    result_in.cycles  = i_result_cycles;
    result_in.tag     = i_result_tag;
    result_in.payload = i_result_payload;
  end

  sop_fifo #(
      .WIDTH($bits(result_entry_t)),
      .DEPTH(RESULT_DEPTH)
  ) u_result_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_result_push),
      .i_push_data(result_in),
      .i_pop      (result_pop),
      .o_head     (result_head),
      .o_empty    (result_empty),
      .o_full     (o_result_full),
      .o_count    (result_count)
  );

  // header fields
  always_comb begin
    header        = '0;
    header.status = result_head.status;
    header.k      = result_head.k;
    header.metric = result_head.metric;
    header.cycles = result_head.cycles;
    header.tag    = result_head.tag;
  end

  // payload beat count is ceil(k / 64), or none for a non-pass result
  always_comb begin
    last_beat = '0;
    if (result_head.status == ST_PASS) begin
      last_beat = BEAT_W'((result_head.k + K_W'(WORD_W - 1)) >> LANE_W);
    end
  end

  // payload words, bits at or above k forced to zero
  assign payload_words = PAYLOAD_W'(result_head.payload);
  assign word_index = beat_r - 1'b1;
  assign payload_word = payload_words[word_index];
  assign bits_left = result_head.k - K_W'({word_index, LANE_W'(0)});

  always_comb begin
    for (int b = 0; b < WORD_W; b++) begin
      payload_mask[b] = K_W'(b) < bits_left;
    end
  end

  // output register, refilled whenever it is empty or taken
  assign load = !result_empty && (!out_valid_r || i_res_tready);
  assign result_pop = load && (beat_r == last_beat);

  always_comb begin
    out_valid_nxt = out_valid_r;
    out_data_nxt  = out_data_r;
    out_last_nxt  = out_last_r;
    beat_nxt      = beat_r;
    if (load) begin
      out_valid_nxt = 1'b1;
      out_data_nxt  = (beat_r == '0) ? WORD_W'(header) : (payload_word & payload_mask);
      out_last_nxt  = (beat_r == last_beat);
      beat_nxt      = (beat_r == last_beat) ? '0 : beat_r + 1'b1;
    end else if (i_res_tready) begin
      out_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_last_r  <= 1'b0;
      beat_r      <= '0;
    end else begin
      out_valid_r <= out_valid_nxt;
      out_last_r  <= out_last_nxt;
      beat_r      <= beat_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    out_data_r <= out_data_nxt;
  end

  assign o_res_tvalid = i_rst_n && out_valid_r;
  assign o_res_tdata = out_data_r;
  assign o_res_tlast = out_last_r;
  assign o_result_pending = (result_count != '0) || out_valid_r;

`ifndef SYNTHESIS
  a_res_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_tvalid && !i_res_tready |=> o_res_tvalid && $stable(
      o_res_tdata
  ) && $stable(
      o_res_tlast
  ));
  a_beat_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !result_empty |-> beat_r <= last_beat);
  a_beat_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_empty |-> beat_r == '0);
`endif

endmodule
