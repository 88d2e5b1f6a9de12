module sop_ldpc_host_result
  import sop_ldpc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // result tokens in descriptor order
    input  logic                i_token_push,
    input  logic    [TAG_W-1:0] i_token_tag,
    input  status_e             i_token_status,
    output logic                o_token_full,

    // a decoded CB's cycle count runs from its load start
    input logic i_load_start,

    // decoded results from the output buffers
    input  logic        i_out_valid,
    output logic        o_out_ready,
    input  logic [63:0] i_out_data,
    input  logic        i_out_last,

    output logic        o_res_tvalid,
    input  logic        i_res_tready,
    output logic [63:0] o_res_tdata,
    output logic        o_res_tlast,

    // header sent, for the counters and the interrupt
    output logic                 o_sent,
    output status_e              o_sent_status,
    output logic    [ITER_W-1:0] o_sent_iterations,
    output logic    [ TAG_W-1:0] o_sent_tag,
    output logic                 o_pending
);

  localparam int TOKEN_DEPTH = 4;
  localparam int TOKEN_COUNT_W = $clog2(TOKEN_DEPTH + 1);
  localparam int TIMERS = 4;
  localparam int TIMER_W = $clog2(TIMERS);
  localparam logic [CYCLE_W-1:0] CYCLES_MAX = '1;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    status_e          status;
  } token_t;

  token_t token_in;
  token_t token_head;
  logic token_empty;
  logic [TOKEN_COUNT_W-1:0] token_count;
  logic token_pop;

  logic [TIMERS-1:0][CYCLE_W-1:0] timer_r;
  logic [TIMER_W-1:0] timer_start_r;
  logic [TIMER_W-1:0] timer_read_r;
  logic [TIMER_W:0] timer_count_r;
  logic timer_release;

  logic res_valid_r;
  logic [63:0] res_data_r;
  logic res_last_r;
  logic res_header_r;
  logic out_header_next_r;
  logic decoded;
  logic load;
  logic [63:0] beat;
  logic data_clk;

  assign token_in.tag = i_token_tag;
  assign token_in.status = i_token_status;

  sop_fifo #(
      .WIDTH($bits(token_t)),
      .DEPTH(TOKEN_DEPTH)
  ) u_tokens (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_token_push),
      .i_push_data(token_in),
      .i_pop      (token_pop),
      .o_head     (token_head),
      .o_empty    (token_empty),
      .o_full     (o_token_full),
      .o_count    (token_count)
  );

  // cycle counters, one per CB between its load start and its header
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_start_r <= '0;
      timer_read_r  <= '0;
      timer_count_r <= '0;
    end else begin
      if (i_load_start) begin
        timer_start_r <= timer_start_r + 1'b1;
      end
      if (timer_release) begin
        timer_read_r <= timer_read_r + 1'b1;
      end
      timer_count_r <= timer_count_r + (TIMER_W + 1)'(i_load_start) - (TIMER_W + 1)'(timer_release);
    end
  end

  // a counter reads the elapsed cycles plus one, the header is offered a cycle later
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < TIMERS; i++) begin
      if (i_load_start && timer_start_r == TIMER_W'(i)) begin
        timer_r[i] <= CYCLE_W'(2);
      end else if (timer_r[i] != CYCLES_MAX) begin
        timer_r[i] <= timer_r[i] + 1'b1;
      end
    end
  end

  // a decoded CB's token carries STATUS_PASS, its own status comes with its header
  assign decoded = !token_empty && token_head.status == STATUS_PASS;
  assign load = !token_empty && (!decoded || i_out_valid) && (!res_valid_r || i_res_tready);
  assign o_out_ready = i_rst_n && decoded && (!res_valid_r || i_res_tready);
  assign token_pop = load && (!decoded || i_out_last);
  assign timer_release = load && decoded && out_header_next_r;

  always_comb begin
    beat = '0;
    if (!decoded) begin
      beat[HDR_STATUS_LSB+:3]  = token_head.status;
      beat[HDR_TAG_LSB+:TAG_W] = token_head.tag;
    end else if (out_header_next_r) begin
      beat = i_out_data;
      beat[HDR_CYCLES_LSB+:CYCLE_W] = timer_r[timer_read_r];
      beat[HDR_TAG_LSB+:TAG_W] = token_head.tag;
    end else begin
      beat = i_out_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r       <= 1'b0;
      res_last_r        <= 1'b0;
      res_header_r      <= 1'b0;
      out_header_next_r <= 1'b1;
    end else begin
      if (load) begin
        res_valid_r  <= 1'b1;
        res_last_r   <= !decoded || i_out_last;
        res_header_r <= !decoded || out_header_next_r;
      end else if (i_res_tready) begin
        res_valid_r <= 1'b0;
      end
      if (load && decoded) begin
        out_header_next_r <= i_out_last;
      end
    end
  end

  sop_clock_gate u_data_gate (
      .i_clk    (i_clk),
      .i_en     (load),
      .i_test_en(1'b0),
      .o_clk    (data_clk)
  );

  always_ff @(posedge data_clk) begin
    res_data_r <= beat;
  end

  assign o_res_tvalid = i_rst_n && res_valid_r;
  assign o_res_tdata = res_data_r;
  assign o_res_tlast = res_last_r;

  assign o_sent = o_res_tvalid && i_res_tready && res_header_r;
  assign o_sent_status = status_e'(res_data_r[HDR_STATUS_LSB+:3]);
  assign o_sent_iterations = res_data_r[HDR_ITER_LSB+:ITER_W];
  assign o_sent_tag = res_data_r[HDR_TAG_LSB+:TAG_W];
  assign o_pending = !token_empty || res_valid_r;

`ifndef SYNTHESIS
  a_res_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_tvalid && !i_res_tready |=> o_res_tvalid && $stable(
      o_res_tdata
  ) && $stable(
      o_res_tlast
  ));
  a_timer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_start |-> timer_count_r < (TIMER_W + 1)'(TIMERS) || timer_release);
  a_timer_for_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) timer_release |-> timer_count_r != '0);
  a_token_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_token_push |-> token_count != TOKEN_COUNT_W'(TOKEN_DEPTH));
  a_out_only_for_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_out_ready |-> decoded);
  a_idle_after_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> !o_res_tvalid && !o_sent);
`endif

endmodule
