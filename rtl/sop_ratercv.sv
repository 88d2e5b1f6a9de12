module sop_ratercv
  import sop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic              i_llr_tvalid,
    output logic              o_llr_tready,
    input  logic [WORD_W-1:0] i_llr_tdata,
    input  logic              i_llr_tlast,

    input  logic             i_cmd_valid,
    output logic             o_cmd_ready,
    input  logic             i_cmd_drop,
    input  logic [BUF_W-1:0] i_cmd_buf,
    input  job_t             i_cmd_job,
    output logic             o_done_valid,
    output logic             o_done_len_err,

    input  logic                   i_chan_rd_en,
    input  logic [      BUF_W-1:0] i_chan_rd_buf,
    input  logic [CHAN_ADDR_W-1:0] i_chan_rd_addr,
    output logic [     WORD_W-1:0] o_chan_rd_data_lo,
    output logic [     WORD_W-1:0] o_chan_rd_data_hi
);

  localparam int LANE_W = $clog2(LANES);
  localparam int CHUNK_W = N_LOG_MAX - LANE_W;
  localparam int BEAT_W = E_W - LANE_W;
  localparam int PIECE_W = LANE_W;
  localparam int BLOCK_W = 5;
  localparam int BLOCK_LOG_W = 3;
  localparam int HALF_POS_W = N_LOG_MAX - 1;
  localparam int HALVES = 2;
  localparam int SUM_W = LLR_W + 1;
  localparam logic [LLR_W-1:0] LLR_POS_MAX = LLR_W'(LLR_MAX);
  localparam logic [LLR_W-1:0] LLR_NEG_MAX = LLR_W'(-LLR_MAX);
  localparam logic [LANE_W-1:0] LANE_LAST = LANE_W'(LANES - 1);

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_DATA  = 2'd1,
    ST_DRAIN = 2'd2,
    ST_FLUSH = 2'd3
  } state_e;

  // command and packet state
  state_e                                                  state_r;
  state_e                                                  state_nxt;
  logic                                                    loading_r;
  logic                                                    loading_nxt;
  logic                                                    len_err_r;
  logic                                                    len_err_nxt;
  logic     [      BUF_W-1:0]                              load_buf_r;
  rm_mode_e                                                mode_r;
  logic     [     BEAT_W-1:0]                              beats_m1_r;
  logic     [     LANE_W-1:0]                              lanes_last_r;
  logic     [     LANE_W-1:0]                              shift_r;
  logic     [    CHUNK_W-1:0]                              chunk_last_r;
  logic     [BLOCK_LOG_W-1:0]                              block_log_r;
  logic     [     BEAT_W-1:0]                              beat_r;
  logic     [     BEAT_W-1:0]                              beat_nxt;
  logic     [    CHUNK_W-1:0]                              data_chunk_r;
  logic     [    CHUNK_W-1:0]                              data_chunk_nxt;
  logic                                                    folded_r;
  logic                                                    folded_nxt;
  logic     [    CHUNK_W-1:0]                              fill_chunk_r;
  logic     [    CHUNK_W-1:0]                              fill_chunk_nxt;
  logic     [    CHUNK_W-1:0]                              fill_left_r;
  logic     [    CHUNK_W-1:0]                              fill_left_nxt;
  logic     [      LANES-1:0][ LLR_W-1:0]                  carry_r;
  logic     [      LANES-1:0][ LLR_W-1:0]                  carry_nxt;

  // chunk stage
  logic                                                    chunk_valid_r;
  logic                                                    chunk_valid_nxt;
  logic     [    CHUNK_W-1:0]                              chunk_index_r;
  logic     [    CHUNK_W-1:0]                              chunk_index_nxt;
  logic     [      LANES-1:0][ LLR_W-1:0]                  chunk_data_r;
  logic     [      LANES-1:0][ LLR_W-1:0]                  chunk_data_nxt;
  logic     [      LANES-1:0]                              chunk_mask_r;
  logic     [      LANES-1:0]                              chunk_mask_nxt;
  logic                                                    chunk_acc_r;
  logic                                                    chunk_acc_nxt;
  logic     [    PIECE_W-1:0]                              piece_r;
  logic     [    PIECE_W-1:0]                              piece_nxt;
  logic     [    PIECE_W-1:0]                              piece_last_r;
  logic     [    PIECE_W-1:0]                              piece_last_nxt;

  // request stage
  logic                                                    req_valid_r;
  logic                                                    req_acc_r;
  logic                                                    req_half_r;
  logic     [CHAN_ADDR_W-1:0]                              req_word_r;
  logic     [      LANES-1:0][ LLR_W-1:0]                  req_data_r;
  logic     [      LANES-1:0]                              req_mask_r;
  logic                                                    req_half_nxt;
  logic     [CHAN_ADDR_W-1:0]                              req_word_nxt;
  logic     [      LANES-1:0][ LLR_W-1:0]                  req_data_nxt;
  logic     [      LANES-1:0]                              req_mask_nxt;

  // write stage
  logic                                                    wr_valid_r;
  logic                                                    wr_acc_r;
  logic                                                    wr_forward_r;
  logic                                                    wr_half_r;
  logic     [CHAN_ADDR_W-1:0]                              wr_word_r;
  logic     [      LANES-1:0][ LLR_W-1:0]                  wr_data_r;
  logic     [      LANES-1:0]                              wr_mask_r;
  logic     [      LANES-1:0][ LLR_W-1:0]                  merged;
  logic     [      LANES-1:0][ LLR_W-1:0]                  merged_r;
  logic     [      LANES-1:0][ LLR_W-1:0]                  old_word;

  // ram ports
  logic     [   NUM_BUFS-1:0][HALVES-1:0]                  ram_wr_en;
  logic     [   NUM_BUFS-1:0][HALVES-1:0]                  ram_rd_en;
  logic     [   NUM_BUFS-1:0][HALVES-1:0][CHAN_ADDR_W-1:0] ram_rd_addr;
  logic     [   NUM_BUFS-1:0][HALVES-1:0][     WORD_W-1:0] ram_rd_data;
  logic     [     WORD_W-1:0]                              ram_wr_mask;
  logic     [      BUF_W-1:0]                              dec_buf_r;

  // derived command fields
  logic                                                    cmd_take;
  logic                                                    load_take;
  logic     [        E_W-1:0]                              cmd_e_m1;
  logic     [        E_W-1:0]                              cmd_n;
  logic     [        E_W-1:0]                              cmd_punctured;
  logic     [      CHUNK_W:0]                              cmd_chunks;
  logic     [      CHUNK_W:0]                              cmd_beats;

  // beat and chunk selection
  logic                                                    beat_take;
  logic                                                    beat_last;
  logic                                                    chunk_take;
  logic                                                    fill_take;
  logic                                                    pipe_empty;
  logic     [      LANES-1:0][ LLR_W-1:0]                  beat_llr;
  logic     [      LANES-1:0][ LLR_W-1:0]                  beat_shifted;
  logic     [      LANES-1:0]                              beat_valid_lanes;
  logic     [     LANE_W-1:0]                              beat_lane_last;

  // piece addressing
  logic     [     LANE_W-1:0]                              piece_lane;
  logic     [  N_LOG_MAX-1:0]                              piece_position;
  logic     [    BLOCK_W-1:0]                              piece_block;
  logic     [    BLOCK_W-1:0]                              piece_perm;
  logic     [ HALF_POS_W-1:0]                              piece_offset;
  logic     [ HALF_POS_W-1:0]                              piece_in_half;
  logic     [     LANE_W-1:0]                              piece_rotate;
  logic     [      LANES-1:0]                              piece_lanes;

  // read-modify-write
  logic                                                    rmw_hit;
  logic                                                    rmw_read;

  function automatic logic [PIECE_W-1:0] piece_of_lane(input logic [LANE_W-1:0] lane,
                                                       input logic [BLOCK_LOG_W-1:0] block_log);
    return (block_log >= BLOCK_LOG_W'(LANE_W)) ? '0 : PIECE_W'(lane >> block_log);
  endfunction

  function automatic logic [LLR_W-1:0] add_saturated(input logic [LLR_W-1:0] a,
                                                     input logic [LLR_W-1:0] b);
    logic signed [SUM_W-1:0] sum;
    sum = $signed({a[LLR_W-1], a}) + $signed({b[LLR_W-1], b});
    if (sum > $signed(SUM_W'(LLR_MAX))) begin
      return LLR_POS_MAX;
    end
    if (sum < $signed(-SUM_W'(LLR_MAX))) begin
      return LLR_NEG_MAX;
    end
    return sum[LLR_W-1:0];
  endfunction

  // command decode
  assign o_cmd_ready = i_rst_n && state_r == ST_IDLE;
  assign cmd_take = i_cmd_valid && o_cmd_ready;
  assign load_take = cmd_take && !i_cmd_drop;
  assign cmd_e_m1 = i_cmd_job.e - E_W'(1);
  assign cmd_n = E_W'(1) << i_cmd_job.n_log;
  assign cmd_punctured = cmd_n - i_cmd_job.e;
  assign cmd_chunks = (CHUNK_W + 1)'(cmd_n >> LANE_W);
  assign cmd_beats = (CHUNK_W + 1)'(cmd_e_m1 >> LANE_W) + (CHUNK_W + 1)'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_buf_r   <= '0;
      mode_r       <= RM_REPETITION;
      beats_m1_r   <= '0;
      lanes_last_r <= '0;
      chunk_last_r <= '0;
      block_log_r  <= '0;
      shift_r      <= '0;
    end else if (load_take) begin
      load_buf_r   <= i_cmd_buf;
      mode_r       <= i_cmd_job.mode;
      beats_m1_r   <= BEAT_W'(cmd_e_m1 >> LANE_W);
      lanes_last_r <= cmd_e_m1[LANE_W-1:0];
      chunk_last_r <= CHUNK_W'(cmd_chunks - (CHUNK_W + 1)'(1));
      block_log_r  <= BLOCK_LOG_W'(i_cmd_job.n_log - N_LOG_W'(N_LOG_MIN));
      shift_r      <= (i_cmd_job.mode == RM_PUNCTURING) ? cmd_punctured[LANE_W-1:0] : '0;
    end
  end

  // beat lanes
  assign o_llr_tready = i_rst_n && ((state_r == ST_DATA && chunk_take) || state_r == ST_DRAIN);
  assign beat_take = i_llr_tvalid && o_llr_tready;
  assign beat_last = beat_r == beats_m1_r;
  assign beat_lane_last = (beat_last && mode_r == RM_REPETITION) ? lanes_last_r : LANE_LAST;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      beat_llr[lane] = LLR_W'($signed(i_llr_tdata[lane*LLR_W+:PORT_LLR_W]));
      beat_valid_lanes[lane] = !beat_last || LANE_W'(lane) <= lanes_last_r;
    end
  end

  // puncturing delays the stream by shift_r lanes, the carry holds the previous beat
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (LANE_W'(lane) >= shift_r) begin
        beat_shifted[lane] = beat_llr[LANE_W'(lane)-shift_r];
      end else begin
        beat_shifted[lane] = carry_r[LANE_W'(lane)-shift_r];
      end
    end
  end

  // packet control
  always_comb begin
    state_nxt      = state_r;
    loading_nxt    = loading_r;
    len_err_nxt    = len_err_r;
    beat_nxt       = beat_r;
    data_chunk_nxt = data_chunk_r;
    folded_nxt     = folded_r;
    fill_chunk_nxt = fill_chunk_r;
    fill_left_nxt  = fill_left_r;
    carry_nxt      = carry_r;

    case (state_r)
      ST_IDLE: begin
        if (cmd_take) begin
          state_nxt   = i_cmd_drop ? ST_DRAIN : ST_DATA;
          loading_nxt = !i_cmd_drop;
          len_err_nxt = 1'b0;
          beat_nxt    = '0;
          folded_nxt  = 1'b0;
          carry_nxt   = '0;
          case (i_cmd_job.mode)
            RM_PUNCTURING: begin
              data_chunk_nxt = CHUNK_W'(cmd_punctured >> LANE_W);
              fill_chunk_nxt = '0;
              fill_left_nxt  = CHUNK_W'(cmd_punctured >> LANE_W);
            end
            RM_SHORTENING: begin
              data_chunk_nxt = '0;
              fill_chunk_nxt = CHUNK_W'(cmd_beats);
              fill_left_nxt  = CHUNK_W'(cmd_chunks - cmd_beats);
            end
            default: begin
              data_chunk_nxt = '0;
              fill_chunk_nxt = '0;
              fill_left_nxt  = '0;
            end
          endcase
          if (i_cmd_drop) begin
            fill_left_nxt = '0;
          end
        end
      end

      ST_DATA: begin
        if (beat_take) begin
          beat_nxt  = beat_r + BEAT_W'(1);
          carry_nxt = beat_llr;
          if (data_chunk_r == chunk_last_r) begin
            data_chunk_nxt = '0;
            folded_nxt     = 1'b1;
          end else begin
            data_chunk_nxt = data_chunk_r + CHUNK_W'(1);
          end
          if (i_llr_tlast) begin
            state_nxt   = ST_FLUSH;
            len_err_nxt = !beat_last;
          end else if (beat_last) begin
            state_nxt   = ST_DRAIN;
            len_err_nxt = 1'b1;
          end
        end
      end

      ST_DRAIN: begin
        if (beat_take && i_llr_tlast) begin
          state_nxt = ST_FLUSH;
        end
      end

      default: begin
        if (fill_left_r == '0 && pipe_empty) begin
          state_nxt   = ST_IDLE;
          loading_nxt = 1'b0;
        end
      end
    endcase

    if (fill_take) begin
      fill_chunk_nxt = fill_chunk_r + CHUNK_W'(1);
      fill_left_nxt  = fill_left_r - CHUNK_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      loading_r    <= 1'b0;
      len_err_r    <= 1'b0;
      beat_r       <= '0;
      data_chunk_r <= '0;
      folded_r     <= 1'b0;
      fill_chunk_r <= '0;
      fill_left_r  <= '0;
    end else begin
      state_r      <= state_nxt;
      loading_r    <= loading_nxt;
      len_err_r    <= len_err_nxt;
      beat_r       <= beat_nxt;
      data_chunk_r <= data_chunk_nxt;
      folded_r     <= folded_nxt;
      fill_chunk_r <= fill_chunk_nxt;
      fill_left_r  <= fill_left_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    carry_r <= carry_nxt;
  end

  assign pipe_empty = !chunk_valid_r && !req_valid_r && !wr_valid_r;
  assign o_done_valid = state_r == ST_FLUSH && fill_left_r == '0 && pipe_empty;
  assign o_done_len_err = len_err_r;

  // chunk stage
  // fill chunks take the slots in which no beat arrives, and the rest follow the packet
  assign chunk_take = !chunk_valid_r || piece_r == piece_last_r;
  assign fill_take = chunk_take && loading_r && fill_left_r != '0 && !beat_take
      && state_r != ST_IDLE;

  always_comb begin
    chunk_valid_nxt = chunk_valid_r;
    chunk_index_nxt = chunk_index_r;
    chunk_data_nxt  = chunk_data_r;
    chunk_mask_nxt  = chunk_mask_r;
    chunk_acc_nxt   = chunk_acc_r;
    piece_nxt       = piece_r;
    piece_last_nxt  = piece_last_r;

    if (chunk_valid_r) begin
      piece_nxt = piece_r + PIECE_W'(1);
    end

    if (chunk_take) begin
      chunk_valid_nxt = 1'b0;
      piece_nxt       = '0;
      if (beat_take && state_r == ST_DATA) begin
        chunk_valid_nxt = 1'b1;
        chunk_index_nxt = data_chunk_r;
        chunk_acc_nxt   = folded_r && mode_r == RM_REPETITION;
        piece_last_nxt  = piece_of_lane(beat_lane_last, block_log_r);
        for (int lane = 0; lane < LANES; lane++) begin
          chunk_data_nxt[lane] = beat_shifted[lane];
          chunk_mask_nxt[lane] = 1'b1;
          if (!beat_valid_lanes[lane]) begin
            if (mode_r == RM_SHORTENING) begin
              chunk_data_nxt[lane] = LLR_POS_MAX;
            end
            if (mode_r == RM_REPETITION) begin
              chunk_mask_nxt[lane] = 1'b0;
            end
          end
        end
      end else if (fill_take) begin
        chunk_valid_nxt = 1'b1;
        chunk_index_nxt = fill_chunk_r;
        chunk_acc_nxt   = 1'b0;
        piece_last_nxt  = piece_of_lane(LANE_LAST, block_log_r);
        chunk_mask_nxt  = '1;
        for (int lane = 0; lane < LANES; lane++) begin
          chunk_data_nxt[lane] = (mode_r == RM_SHORTENING) ? LLR_POS_MAX : '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chunk_valid_r <= 1'b0;
      piece_r       <= '0;
    end else begin
      chunk_valid_r <= chunk_valid_nxt;
      piece_r       <= piece_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    chunk_index_r <= chunk_index_nxt;
    chunk_data_r  <= chunk_data_nxt;
    chunk_mask_r  <= chunk_mask_nxt;
    chunk_acc_r   <= chunk_acc_nxt;
    piece_last_r  <= piece_last_nxt;
  end

  // piece address
  // a block of the sub-block interleaver holds N/32 positions, so below N = 256 one
  // chunk spans 2, 4 or 8 blocks and is written as that many lane-masked pieces
  assign piece_lane = LANE_W'(piece_r << block_log_r);
  assign piece_position = {chunk_index_r, piece_lane};
  assign piece_block = BLOCK_W'(piece_position >> block_log_r);
  assign piece_perm = sop_tables_pkg::SUBBLOCK_PERM[piece_block];
  assign piece_offset = HALF_POS_W'(piece_position & ((N_LOG_MAX'(1) << block_log_r) - 1'b1));
  assign piece_in_half = (HALF_POS_W'(piece_perm[BLOCK_W-2:0]) << block_log_r) | piece_offset;
  assign piece_rotate = piece_in_half[LANE_W-1:0] - piece_lane;
  assign req_half_nxt = piece_perm[BLOCK_W-1];
  assign req_word_nxt = CHAN_ADDR_W'(piece_in_half >> LANE_W);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      piece_lanes[lane] = piece_of_lane(LANE_W'(lane), block_log_r) == piece_r;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      req_data_nxt[lane] = chunk_data_r[LANE_W'(lane)-piece_rotate];
      req_mask_nxt[lane] = chunk_mask_r[LANE_W'(lane)-piece_rotate]
          && piece_lanes[LANE_W'(lane)-piece_rotate];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else begin
      req_valid_r <= chunk_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    req_acc_r  <= chunk_acc_r;
    req_half_r <= req_half_nxt;
    req_word_r <= req_word_nxt;
    req_data_r <= req_data_nxt;
    req_mask_r <= req_mask_nxt;
  end

  // read for accumulation
  // the word written in this cycle is forwarded instead of read, because a read and a
  // write of one address in one cycle is undefined in the macro
  assign rmw_hit  = wr_valid_r && wr_half_r == req_half_r && wr_word_r == req_word_r;
  assign rmw_read = req_valid_r && req_acc_r && !rmw_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= req_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_acc_r     <= req_acc_r;
    wr_forward_r <= req_acc_r && rmw_hit;
    wr_half_r    <= req_half_r;
    wr_word_r    <= req_word_r;
    wr_data_r    <= req_data_r;
    wr_mask_r    <= req_mask_r;
    merged_r     <= merged;
  end

  // merge
  assign old_word = wr_forward_r ? merged_r : ram_rd_data[load_buf_r][wr_half_r];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      merged[lane] = old_word[lane];
      if (wr_mask_r[lane]) begin
        merged[lane] = wr_acc_r ? add_saturated(old_word[lane], wr_data_r[lane]) : wr_data_r[lane];
      end
      ram_wr_mask[lane*LLR_W+:LLR_W] = {LLR_W{wr_mask_r[lane]}};
    end
  end

  // channel buffers
  always_comb begin
    for (int buffer = 0; buffer < NUM_BUFS; buffer++) begin
      for (int half = 0; half < HALVES; half++) begin
        ram_wr_en[buffer][half] = wr_valid_r && load_buf_r == BUF_W'(buffer)
            && wr_half_r == 1'(half);
        ram_rd_en[buffer][half] = i_chan_rd_en && i_chan_rd_buf == BUF_W'(buffer);
        ram_rd_addr[buffer][half] = i_chan_rd_addr;
        if (rmw_read && load_buf_r == BUF_W'(buffer) && req_half_r == 1'(half)) begin
          ram_rd_en[buffer][half]   = 1'b1;
          ram_rd_addr[buffer][half] = req_word_r;
        end
      end
    end
  end

  for (genvar buffer = 0; buffer < NUM_BUFS; buffer++) begin : g_buffer
    for (genvar half = 0; half < HALVES; half++) begin : g_half
      sop_ram_1r1w #(
          .DEPTH(CHAN_DEPTH),
          .WIDTH(WORD_W)
      ) u_ram (
          .i_clk    (i_clk),
          .i_rst_n  (i_rst_n),
          .i_wr_en  (ram_wr_en[buffer][half]),
          .i_wr_addr(wr_word_r),
          .i_wr_data(merged),
          .i_wr_mask(ram_wr_mask),
          .i_rd_en  (ram_rd_en[buffer][half]),
          .i_rd_addr(ram_rd_addr[buffer][half]),
          .o_rd_data(ram_rd_data[buffer][half])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_buf_r <= '0;
    end else if (i_chan_rd_en) begin
      dec_buf_r <= i_chan_rd_buf;
    end
  end

  assign o_chan_rd_data_lo = ram_rd_data[dec_buf_r][0];
  assign o_chan_rd_data_hi = ram_rd_data[dec_buf_r][1];

`ifndef SYNTHESIS
  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      i_cmd_drop
  ) && $stable(
      i_cmd_buf
  ) && $stable(
      i_cmd_job
  ));

  a_llr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_llr_tvalid && !o_llr_tready |=> i_llr_tvalid && $stable(
      i_llr_tdata
  ) && $stable(
      i_llr_tlast
  ));

  a_job_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_take |-> i_cmd_job.n_log >= N_LOG_W'(N_LOG_MIN) && i_cmd_job.n_log <= N_LOG_W'(N_LOG_MAX)
        && i_cmd_job.e != '0 && int'(i_cmd_job.e) <= E_MAX);

  a_job_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_take |-> (i_cmd_job.mode == RM_REPETITION) == (i_cmd_job.e >= cmd_n)
        && i_cmd_job.mode != rm_mode_e'(2'd3));

  a_no_ready_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_IDLE |-> !o_llr_tready);

  a_no_read_of_loading_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_chan_rd_en && loading_r && i_chan_rd_buf == load_buf_r));

  a_forward_whole_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_valid_r && req_acc_r && rmw_hit |-> wr_acc_r);

  a_chunk_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chunk_valid_r |-> chunk_index_r <= chunk_last_r && piece_r <= piece_last_r);

  a_write_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_valid_r |-> wr_mask_r != '0);

  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_valid |=> !o_done_valid && state_r == ST_IDLE);

  a_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_IDLE |-> pipe_empty && !loading_r);
`endif

endmodule
