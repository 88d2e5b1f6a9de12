module sop_ldpc_output
  import sop_ldpc_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_cfg_valid,
    input out_cfg_t i_cfg,

    // hard decisions, one column a transfer
    input  logic              i_hd_valid,
    output logic              o_hd_ready,
    input  logic [ LANES-1:0] i_hd,
    input  logic              i_hd_last,
    input  logic [ITER_W-1:0] i_iterations,
    input  logic              i_stop_met,

    // header and payload beats to the result formatter
    output logic        o_res_valid,
    input  logic        i_res_ready,
    output logic [63:0] o_res_data,
    output logic        o_res_last
);

  localparam int WORD_W = 64;
  localparam int WORD_BITS_W = 7;
  localparam int FILL_W = 6;
  localparam int ROTATE_STAGES = FILL_W / 2;
  localparam int TOTAL_W = 8;
  localparam int CHUNKS = (LANES + WORD_W - 1) / WORD_W;
  localparam int CHUNK_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam int COLUMN_W = CHUNKS * WORD_W;
  localparam int ADDR_W = $clog2(OUT_WORDS);
  localparam int BUFFERS = 2;
  localparam int QUEUE_DEPTH = 2;
  localparam int QUEUE_PTR_W = 1;
  localparam int QUEUE_COUNT_W = 2;

  typedef enum logic [1:0] {
    BUF_FREE,
    BUF_FILLING,
    BUF_FULL,
    BUF_DRAINING
  } buf_state_e;

  typedef struct packed {
    logic              last;
    logic [WORD_W-1:0] data;
  } beat_t;

  // settings of the next code block
  out_cfg_t                                   pending_r;
  logic                                       pending_valid_r;

  // code block in the packer
  logic                                       active_r;
  logic                                       got_last_r;
  logic                                       buf_r;
  logic       [          Z_W-1:0]             z_r;
  logic       [         KP_W-1:0]             remaining_r;
  logic       [         KP_W-1:0]             length_r;
  crc_e                                       crc_r;
  logic       [       ITER_W-1:0]             iterations_r;
  logic                                       stop_met_r;
  logic       [          Z_W-1:0]             pending_take_r;
  logic       [         KP_W-1:0]             pending_rest_r;
  logic       [          Z_W-1:0]             z_use;
  logic       [         KP_W-1:0]             rest_use;
  logic       [          Z_W-1:0]             next_take;
  logic                                       start_ok;
  logic                                       tail_idle;
  logic                                       accept;
  logic                                       cb_start;
  logic                                       ending;

  // column and accumulator
  logic       [     COLUMN_W-1:0]             column;
  logic       [      CHUNK_W-1:0]             chunk_index_r;
  logic       [          Z_W-1:0]             left_r;
  logic       [          Z_W-1:0]             left;
  logic                                       last_chunk;
  logic                                       take_ok;
  logic                                       consume;
  logic       [  WORD_BITS_W-1:0]             chunk_bits;
  logic       [       WORD_W-1:0]             chunk;
  logic       [       WORD_W-1:0]             acc_r;
  logic       [       FILL_W-1:0]             fill_r;
  logic       [       WORD_W-1:0]             rotated;
  logic       [       WORD_W-1:0]             rotate_in;
  logic       [ROTATE_STAGES-1:0][       3:0] rotate_sel;
  logic       [       CHUNKS-1:0]             chunk_sel;
  logic       [       WORD_W-1:0]             below_fill;
  logic       [       WORD_W-1:0]             word_next;
  logic       [      TOTAL_W-1:0]             total;
  logic                                       emit_full;
  logic                                       emit_partial;
  logic       [       ADDR_W-1:0]             word_count_r;

  // packed words
  logic                                       word_valid_r;
  logic                                       word_first_r;
  logic                                       word_end_r;
  logic       [       WORD_W-1:0]             word_r;
  logic       [       ADDR_W-1:0]             word_index_r;
  logic                                       payload_full;
  logic                                       payload_part;
  logic       [       WORD_W-1:0]             payload_mask;
  logic                                       write_en;
  logic                                       crc_zero;
  logic                                       end_r;
  logic                                       cb_pass;

  // output buffers
  buf_state_e [      BUFFERS-1:0]             state_r;
  logic                                       fill_sel_r;
  logic                                       drain_sel_r;
  logic       [      BUFFERS-1:0][       2:0] hdr_status_r;
  logic       [      BUFFERS-1:0][ITER_W-1:0] hdr_iterations_r;
  logic       [      BUFFERS-1:0][  KP_W-1:0] hdr_length_r;
  logic       [      BUFFERS-1:0][WORD_W-1:0] rd_data;

  // drain
  logic                                       drain_active_r;
  logic                                       drain_buf_r;
  logic                                       drain_header_r;
  logic       [       ADDR_W-1:0]             drain_index_r;
  logic       [       ADDR_W-1:0]             drain_words_r;
  logic       [         KP_W-1:0]             drain_length;
  logic                                       drain_start;
  logic                                       drain_done;
  logic                                       space;
  logic                                       push_header;
  logic                                       issue_read;
  logic                                       read_valid_r;
  logic                                       read_last_r;
  logic                                       read_buf_r;
  logic       [       WORD_W-1:0]             header;

  // result queue
  beat_t      [  QUEUE_DEPTH-1:0]             queue_r;
  logic       [  QUEUE_PTR_W-1:0]             queue_wr_r;
  logic       [  QUEUE_PTR_W-1:0]             queue_rd_r;
  logic       [QUEUE_COUNT_W-1:0]             queue_count_r;
  logic                                       push;
  logic                                       pop;
  beat_t                                      push_beat;

  // settings arrive at decode start, ahead of the columns
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_valid_r <= 1'b0;
    end else if (i_cfg_valid) begin
      pending_valid_r <= 1'b1;
    end else if (cb_start) begin
      pending_valid_r <= 1'b0;
    end
  end

  // the first column takes min(Z, KP) bits
  always_ff @(posedge i_clk) begin
    if (i_cfg_valid) begin
      pending_r      <= i_cfg;
      pending_take_r <= (KP_W'(i_cfg.z) < i_cfg.kp) ? i_cfg.z : Z_W'(i_cfg.kp);
      pending_rest_r <= (KP_W'(i_cfg.z) < i_cfg.kp) ? i_cfg.kp - KP_W'(i_cfg.z) : '0;
    end
  end

  // column intake, a column is taken in 64-bit chunks and accepted with its last chunk
  assign tail_idle = !word_valid_r && !word_end_r && !end_r;
  assign start_ok = !active_r && pending_valid_r && tail_idle && state_r[fill_sel_r] == BUF_FREE;
  assign take_ok = (active_r && !got_last_r) || start_ok;
  assign consume = i_hd_valid && take_ok;
  assign cb_start = consume && !active_r;
  assign ending = active_r && got_last_r;

  // bits of this column below KP, and of the next column once this one is taken
  assign left = active_r ? left_r : pending_take_r;
  assign last_chunk = (left <= Z_W'(WORD_W));
  assign z_use = active_r ? z_r : pending_r.z;
  assign rest_use = active_r ? remaining_r : pending_rest_r;
  assign next_take = (KP_W'(z_use) < rest_use) ? z_use : Z_W'(rest_use);
  assign o_hd_ready = take_ok && last_chunk;
  assign accept = i_hd_valid && o_hd_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r      <= 1'b0;
      got_last_r    <= 1'b0;
      chunk_index_r <= '0;
    end else if (ending) begin
      active_r   <= 1'b0;
      got_last_r <= 1'b0;
    end else if (consume) begin
      active_r      <= 1'b1;
      got_last_r    <= accept && i_hd_last;
      chunk_index_r <= last_chunk ? '0 : chunk_index_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cb_start) begin
      buf_r        <= fill_sel_r;
      z_r          <= pending_r.z;
      length_r     <= pending_r.length;
      crc_r        <= pending_r.crc;
      iterations_r <= i_iterations;
      stop_met_r   <= i_stop_met;
    end
    if (accept) begin
      left_r      <= next_take;
      remaining_r <= rest_use - KP_W'(next_take);
    end else if (consume) begin
      left_r      <= left - Z_W'(WORD_W);
      remaining_r <= rest_use;
    end
  end

  assign column = COLUMN_W'(i_hd);
  assign chunk_bits = !consume ? '0 : last_chunk ? WORD_BITS_W'(left) : WORD_BITS_W'(WORD_W);

  always_comb begin
    for (int c = 0; c < CHUNKS; c++) begin
      chunk_sel[c] = (chunk_index_r == CHUNK_W'(c)) && (chunk_bits != '0);
    end
  end

  always_comb begin
    chunk = '0;
    for (int c = 0; c < CHUNKS; c++) begin
      chunk = chunk | (column[c*WORD_W+:WORD_W] & {WORD_W{chunk_sel[c]}});
    end
  end

  // the accumulator holds fewer than 64 bits, the chunk is rotated up past them and the part
  // that wraps around starts the next word. Lanes at or above Z come in as zero, so only the
  // chunk that holds bit KP - 1 carries bits beyond its count (fillers). They land above the
  // last bit of the code block and are cut from the final word.
  // The rotation runs in three radix-4 stages under one-hot selects, because those map
  // to and-or cells where binary stages of 2:1 multiplexers cost twice as much.
  always_comb begin
    for (int stage = 0; stage < ROTATE_STAGES; stage++) begin
      for (int amount = 0; amount < 4; amount++) begin
        rotate_sel[stage][amount] = (fill_r[2*stage+:2] == 2'(amount));
      end
    end
  end

  always_comb begin
    rotated = chunk;
    for (int stage = 0; stage < ROTATE_STAGES; stage++) begin
      rotate_in = rotated;
      rotated   = '0;
      for (int amount = 0; amount < 4; amount++) begin
        rotated = rotated | (((rotate_in << (amount << (2 * stage)))
            | (rotate_in >> (WORD_W - (amount << (2 * stage))))) & {WORD_W{rotate_sel[stage][amount]}});
      end
    end
  end

  always_comb begin
    for (int i = 0; i < WORD_W; i++) begin
      below_fill[i] = (FILL_W'(i) < fill_r);
    end
  end

  assign word_next = acc_r | (rotated & ~below_fill);
  assign total = TOTAL_W'(fill_r) + TOTAL_W'(chunk_bits);
  assign emit_full = (total >= TOTAL_W'(WORD_W));
  assign emit_partial = ending && (fill_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || ending) begin
      acc_r        <= '0;
      fill_r       <= '0;
      word_count_r <= '0;
    end else if (emit_full) begin
      acc_r        <= rotated & below_fill;
      fill_r       <= FILL_W'(total - TOTAL_W'(WORD_W));
      word_count_r <= word_count_r + 1'b1;
    end else begin
      acc_r  <= word_next;
      fill_r <= FILL_W'(total);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= 1'b0;
      word_end_r   <= 1'b0;
      end_r        <= 1'b0;
    end else begin
      word_valid_r <= emit_full || emit_partial;
      word_end_r   <= ending;
      end_r        <= word_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit_full || emit_partial) begin
      word_r       <= ending ? (acc_r & below_fill) : word_next;
      word_index_r <= word_count_r;
      word_first_r <= (word_count_r == '0);
    end
  end

  // payload words hold the first LENGTH bits, the rest of the last one is zero
  assign payload_full = (word_index_r < length_r[KP_W-1:FILL_W]);
  assign payload_part = (word_index_r == length_r[KP_W-1:FILL_W]) && (length_r[FILL_W-1:0] != '0);

  always_comb begin
    for (int i = 0; i < WORD_W; i++) begin
      payload_mask[i] = payload_full || (FILL_W'(i) < length_r[FILL_W-1:0]);
    end
  end

  assign write_en = word_valid_r && (payload_full || payload_part);

  // crc over all KP bits, zero padding of the last word leaves a zero remainder zero
  sop_ldpc_output_crc u_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(word_valid_r),
      .i_first(word_first_r),
      .i_crc  (crc_r),
      .i_data (word_r),
      .o_zero (crc_zero)
  );

  assign cb_pass = stop_met_r && (crc_zero || crc_r == CRC_NONE);

  // buffer states, each buffer in turn fills and then drains
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= {BUFFERS{BUF_FREE}};
      fill_sel_r  <= 1'b0;
      drain_sel_r <= 1'b0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (cb_start && fill_sel_r == b[0]) begin
          state_r[b] <= BUF_FILLING;
        end else if (end_r && buf_r == b[0]) begin
          state_r[b] <= BUF_FULL;
        end else if (drain_start && drain_sel_r == b[0]) begin
          state_r[b] <= BUF_DRAINING;
        end else if (drain_done && drain_buf_r == b[0]) begin
          state_r[b] <= BUF_FREE;
        end
      end
      if (cb_start) begin
        fill_sel_r <= !fill_sel_r;
      end
      if (drain_done) begin
        drain_sel_r <= !drain_sel_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (end_r) begin
      hdr_status_r[buf_r]     <= cb_pass ? STATUS_PASS : STATUS_FAIL;
      hdr_iterations_r[buf_r] <= iterations_r;
      hdr_length_r[buf_r]     <= length_r;
    end
  end

  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
    logic              write;
    logic              read;
    logic [ADDR_W-1:0] addr;

    assign write = write_en && buf_r == b[0];
    assign read  = issue_read && drain_buf_r == b[0];
    assign addr  = write ? word_index_r : drain_index_r;

    sop_ram_1rw #(
        .DEPTH(OUT_WORDS),
        .WIDTH(WORD_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_en     (write || read),
        .i_wr     (write),
        .i_addr   (addr),
        .i_wr_data(word_r & payload_mask),
        .o_rd_data(rd_data[b])
    );

`ifndef SYNTHESIS
    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write && read));
`endif
  end

  // drain, a header beat and then ceil(LENGTH/64) payload words
  assign drain_start = !drain_active_r && state_r[drain_sel_r] == BUF_FULL;
  assign drain_length = hdr_length_r[drain_sel_r];
  assign space = (int'(read_valid_r) + int'(queue_count_r) - int'(pop)) < QUEUE_DEPTH;
  assign push_header = drain_active_r && drain_header_r && space;
  assign issue_read = drain_active_r && !drain_header_r && (drain_index_r != drain_words_r) && space;
  assign drain_done = drain_active_r && !drain_header_r && (drain_index_r == drain_words_r) &&
      !read_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_active_r <= 1'b0;
      drain_header_r <= 1'b0;
      read_valid_r   <= 1'b0;
    end else begin
      if (drain_start) begin
        drain_active_r <= 1'b1;
        drain_header_r <= 1'b1;
      end else if (drain_done) begin
        drain_active_r <= 1'b0;
      end else if (push_header) begin
        drain_header_r <= 1'b0;
      end
      read_valid_r <= issue_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (drain_start) begin
      drain_buf_r   <= drain_sel_r;
      drain_index_r <= '0;
      drain_words_r <= ADDR_W'((drain_length + KP_W'(WORD_W - 1)) >> FILL_W);
    end else if (issue_read) begin
      drain_index_r <= drain_index_r + 1'b1;
    end
    if (issue_read) begin
      read_last_r <= (drain_index_r + 1'b1 == drain_words_r);
      read_buf_r  <= drain_buf_r;
    end
  end

  always_comb begin
    header = '0;
    header[HDR_STATUS_LSB+:3] = hdr_status_r[drain_buf_r];
    header[HDR_ITER_LSB+:ITER_W] = hdr_iterations_r[drain_buf_r];
    header[HDR_LENGTH_LSB+:KP_W] = hdr_length_r[drain_buf_r];
  end

  // result queue, a read is issued only with room for it and every read in flight, counting
  // the beat that leaves in this cycle
  assign push = push_header || read_valid_r;
  assign push_beat.last = push_header ? (drain_words_r == '0) : read_last_r;
  assign push_beat.data = push_header ? header : rd_data[read_buf_r];
  assign pop = o_res_valid && i_res_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_wr_r    <= '0;
      queue_rd_r    <= '0;
      queue_count_r <= '0;
    end else begin
      if (push) begin
        queue_wr_r <= (queue_wr_r == QUEUE_PTR_W'(QUEUE_DEPTH - 1)) ? '0 : queue_wr_r + 1'b1;
      end
      if (pop) begin
        queue_rd_r <= (queue_rd_r == QUEUE_PTR_W'(QUEUE_DEPTH - 1)) ? '0 : queue_rd_r + 1'b1;
      end
      queue_count_r <= queue_count_r + QUEUE_COUNT_W'(push) - QUEUE_COUNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      queue_r[queue_wr_r] <= push_beat;
    end
  end

  assign o_res_valid = (queue_count_r != '0);
  assign o_res_data  = queue_r[queue_rd_r].data;
  assign o_res_last  = queue_r[queue_rd_r].last;

`ifndef SYNTHESIS
  logic [LANES-1:0] lanes_above_z;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      lanes_above_z[i] = (i >= int'(z_use));
    end
  end

  a_lanes_above_z_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hd_valid && take_ok |-> (i_hd & lanes_above_z) == '0);
  a_res_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_valid && !i_res_ready |=> o_res_valid && $stable(
      o_res_data
  ) && $stable(
      o_res_last
  ));
  a_hd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hd_valid && !o_hd_ready |=> i_hd_valid && $stable(
      i_hd
  ) && $stable(
      i_hd_last
  ));
  a_cfg_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cfg_valid |-> !pending_valid_r && !cb_start);
  a_chunk_in_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(chunk_index_r) < CHUNKS);
  a_columns_after_cfg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hd_valid |-> active_r || pending_valid_r);
  a_kp_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ending |-> remaining_r == '0 && left_r == '0);
  a_length_below_kp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cb_start |-> pending_r.length <= pending_r.kp && int'(pending_r.kp) <= KP_MAX);
  a_z_in_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cb_start |-> pending_r.z != '0 && int'(pending_r.z) <= LANES);
  a_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r || word_valid_r || end_r |-> state_r[buf_r] == BUF_FILLING);
  a_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_active_r |-> state_r[drain_buf_r] == BUF_DRAINING);
  a_one_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(state_r[0] == BUF_FILLING && state_r[1] == BUF_FILLING));
  a_one_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(state_r[0] == BUF_DRAINING && state_r[1] == BUF_DRAINING));
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(queue_count_r) + int'(read_valid_r) - int'(pop) <= QUEUE_DEPTH);
  a_word_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      word_valid_r |-> int'(word_index_r) < OUT_WORDS);
  a_queue_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> int'(queue_count_r) - int'(pop) < QUEUE_DEPTH);
  a_idle_after_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> !o_res_valid);
`endif

endmodule
