module sop_cfe_map
  import sop_cfe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // mapping job of the stage 1 candidate
    input  logic     i_map_valid,
    output logic     o_map_ready,
    input  map_job_t i_map_job,

    // bundle walk for the estimator
    output logic                o_bundle_valid,
    input  logic                i_bundle_ready,
    output logic [BUNDLE_W-1:0] o_bundle,
    output logic                o_bundle_last,

    // RB walk for the equalizer, of the candidate that moved to stage 2
    input  logic                  i_advance,
    output logic                  o_rb_valid,
    input  logic                  i_rb_ready,
    output logic [     REG_W-1:0] o_rb_reg,
    output logic [EST_SLOT_W-1:0] o_rb_slot,
    output logic                  o_rb_last
);

  localparam int X_LANES = 2;
  localparam int X_W = BUNDLE_W;
  localparam int V_W = BUNDLE_W + 1;
  localparam int ROW_W = 3;
  localparam int RBS_W = 3;
  localparam int COUNT_W = 6;
  localparam int OFFSET_W = 5;
  localparam int LIST_INDEX_W = 6;
  localparam int LIST_ADDR_W = LIST_INDEX_W + 1;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_COUNT_W = 3;

  typedef enum logic [2:0] {
    S1_FREE,
    S1_DIVIDE,
    S1_START,
    S1_GENERATE,
    S1_MERGE,
    S1_WALK,
    S1_HOLD
  } stage1_e;

  function automatic logic [2:0] size_value(input size_e size);
    case (size)
      SIZE_2:  return 3'd2;
      SIZE_3:  return 3'd3;
      default: return 3'd6;
    endcase
  endfunction

  // stage 1 job
  stage1_e                                   s1_state_r;
  logic                                      interleaved_r;
  logic    [              2:0]               bundle_size_r;
  logic    [              2:0]               rows_r;
  logic    [   DURATION_W-1:0]               duration_r;
  logic    [     BUNDLE_W-1:0]               nbundle_r;
  logic    [     BUNDLE_W-1:0]               columns_r;
  logic    [     BUNDLE_W-1:0]               shift_r;
  logic    [     AL_LOG_W-1:0]               al_log_r;
  logic    [      COUNT_W-1:0]               count_r;
  logic    [          X_W-1:0]               x0_r;
  size_e                                     accept_bundle;
  logic    [      COUNT_W-1:0]               accept_count;
  logic    [          X_W-1:0]               accept_x0;

  // start of the walk over x
  logic    [          X_W-1:0]               quotient;
  logic    [        ROW_W-1:0]               remainder;
  logic    [        ROW_W-1:0]               row0_r;
  logic    [          X_W-1:0]               column0_r;
  logic    [          V_W-1:0]               wrap_from_r;
  logic    [          V_W-1:0]               wrap_step_r;
  logic    [          V_W-1:0]               step_r;
  logic    [          V_W-1:0]               mod_from_r;
  logic    [          V_W-1:0]               position0;

  // f(x), two a cycle
  logic    [          V_W-1:0]               position_r;
  logic    [      COUNT_W-1:0]               x_left_r;
  logic    [        X_LANES:0][     V_W-1:0] lane_position;
  logic    [      X_LANES-1:0][BUNDLE_W-1:0] lane_bundle;
  logic    [      X_LANES-1:0][BUNDLE_W-1:0] found_r;
  logic    [      X_LANES-1:0]               found_valid_r;

  // stage 1 mask and bundle walk
  logic    [   BUNDLE_MAX-1:0]               mask1_r;
  logic    [   BUNDLE_MAX-1:0]               mask1_nxt;
  logic    [     BUNDLE_W-1:0]               decode_index;
  logic    [      COUNT_W-1:0]               left1_r;
  logic                                      first_found;
  logic    [     BUNDLE_W-1:0]               first_index;
  logic                                      bundle_load;
  logic                                      bundle_valid_r;
  logic    [     BUNDLE_W-1:0]               bundle_r;
  logic                                      bundle_last_r;
  logic                                      half1_r;
  logic                                      advance;

  // bundle list, one half per stage
  logic                                      list_wr_en;
  logic    [  LIST_ADDR_W-1:0]               list_wr_addr;
  logic                                      list_rd_en;
  logic    [  LIST_ADDR_W-1:0]               list_rd_addr;
  logic    [     BUNDLE_W-1:0]               list_rd_word;
  logic    [     BUNDLE_W-1:0]               list_rd_data_r;
  logic    [ READ_LATENCY-1:0]               list_pending_r;
  logic    [QUEUE_COUNT_W-1:0]               queue_count;
  logic    [     BUNDLE_W-1:0]               queue_head;
  logic                                      queue_empty;
  logic                                      queue_full;
  logic                                      queue_pop;

  // stage 2 list reads
  logic                                      fetch2_r;
  logic                                      half2_r;
  logic    [ LIST_INDEX_W-1:0]               fetch_index_r;
  logic    [   DURATION_W-1:0]               fetch_pass_r;
  logic                                      fetch_end;

  // stage 2 RB walk
  logic                                      walk2_r;
  logic    [              2:0]               bundle_size2_r;
  logic    [   DURATION_W-1:0]               duration2_r;
  logic    [        RBS_W-1:0]               rbs2_r;
  logic    [      COUNT_W-1:0]               count2_r;
  logic    [      COUNT_W-1:0]               left2_r;
  logic    [     BUNDLE_W-1:0]               current2_r;
  logic    [        RBS_W-1:0]               rb2_r;
  logic    [   DURATION_W-1:0]               symbol2_r;
  logic    [     OFFSET_W-1:0]               offset2_r;
  logic    [   EST_SLOT_W-1:0]               slot2_r;
  logic    [     BUNDLE_W-1:0]               walk2_bundle;
  logic    [        REG_W-1:0]               walk2_base;
  logic    [        RBS_W-1:0]               rbs_per_bundle;
  logic                                      rb2_end;
  logic                                      pass2_end;
  logic                                      walk2_end;
  logic                                      rb_load;
  logic                                      rb_valid_r;
  logic    [        REG_W-1:0]               rb_reg_r;
  logic    [   EST_SLOT_W-1:0]               rb_slot_r;
  logic                                      rb_last_r;
  logic                                      stage2_idle;

  // job accept, x0 = FIRST_CCE 6/L and 6 AL / L bundles
  assign o_map_ready   = (s1_state_r == S1_FREE);
  assign accept_bundle = i_map_job.geom.interleaved ? i_map_job.geom.bundle : SIZE_6;

  always_comb begin
    case (accept_bundle)
      SIZE_2: begin
        accept_count = (COUNT_W'(3)) << i_map_job.al_log;
        accept_x0    = X_W'(i_map_job.first_cce) + (X_W'(i_map_job.first_cce) << 1);
      end
      SIZE_3: begin
        accept_count = (COUNT_W'(2)) << i_map_job.al_log;
        accept_x0    = X_W'(i_map_job.first_cce) << 1;
      end
      default: begin
        accept_count = (COUNT_W'(1)) << i_map_job.al_log;
        accept_x0    = X_W'(i_map_job.first_cce);
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (o_map_ready && i_map_valid) begin
      interleaved_r <= i_map_job.geom.interleaved;
      bundle_size_r <= size_value(accept_bundle);
      rows_r        <= i_map_job.geom.interleaved ? size_value(i_map_job.geom.rows) : 3'd1;
      duration_r    <= i_map_job.geom.duration;
      nbundle_r     <= i_map_job.geom.nbundle;
      columns_r     <= i_map_job.geom.columns;
      shift_r       <= i_map_job.geom.interleaved ? i_map_job.geom.shift_mod : '0;
      al_log_r      <= i_map_job.al_log;
      count_r       <= accept_count;
      x0_r          <= accept_x0;
    end
  end

  // x0 = c R + r by restoring steps, R is 2, 3 or 6 (1 when not interleaved)
  always_comb begin
    logic [ROW_W:0] partial;
    partial  = '0;
    quotient = '0;
    for (int step = X_W - 1; step >= 0; step--) begin
      partial = {partial[ROW_W-1:0], x0_r[step]};
      if (partial >= {1'b0, rows_r}) begin
        partial        = partial - {1'b0, rows_r};
        quotient[step] = 1'b1;
      end
    end
    remainder = partial[ROW_W-1:0];
  end

  // non-interleaved mapping steps by one and never wraps
  always_ff @(posedge i_clk) begin
    if (s1_state_r == S1_DIVIDE) begin
      row0_r    <= remainder;
      column0_r <= quotient;
      if (interleaved_r) begin
        wrap_from_r <= V_W'(nbundle_r) - V_W'(columns_r);
        wrap_step_r <= V_W'(columns_r) - V_W'(nbundle_r) + 1'b1;
        step_r      <= V_W'(columns_r);
        mod_from_r  <= V_W'(nbundle_r) - V_W'(shift_r);
      end else begin
        wrap_from_r <= '1;
        wrap_step_r <= V_W'(1);
        step_r      <= V_W'(1);
        mod_from_r  <= '1;
      end
    end
  end

  // v = r C + c, so v(x + 1) = v + C, or v + C - NBUNDLE + 1 from the last row, and f = (v + SHIFT) mod NBUNDLE
  assign position0 = V_W'(column0_r)
      + (row0_r[0] ? V_W'(columns_r) : '0)
      + (row0_r[1] ? V_W'(columns_r) << 1 : '0)
      + (row0_r[2] ? V_W'(columns_r) << 2 : '0);

  function automatic logic [V_W-1:0] next_position(input logic [V_W-1:0] position);
    if (position >= wrap_from_r) begin
      return position + wrap_step_r;
    end
    return position + step_r;
  endfunction

  assign lane_position[0] = position_r;

  for (genvar lane = 0; lane < X_LANES; lane++) begin : g_lane
    assign lane_position[lane+1] = next_position(lane_position[lane]);
    assign lane_bundle[lane] = (lane_position[lane] >= mod_from_r) ?
        BUNDLE_W'(lane_position[lane] - mod_from_r) : BUNDLE_W'(lane_position[lane] + V_W'(shift_r));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_state_r    <= S1_FREE;
      x_left_r      <= '0;
      found_valid_r <= '0;
    end else begin
      found_valid_r <= '0;
      case (s1_state_r)
        S1_FREE: begin
          if (i_map_valid) begin
            s1_state_r <= S1_DIVIDE;
          end
        end
        S1_DIVIDE: s1_state_r <= S1_START;
        S1_START: begin
          s1_state_r <= S1_GENERATE;
          x_left_r   <= count_r;
        end
        S1_GENERATE: begin
          found_valid_r[0] <= 1'b1;
          found_valid_r[1] <= (x_left_r != COUNT_W'(1));
          x_left_r         <= x_left_r - COUNT_W'(X_LANES);
          if (x_left_r <= COUNT_W'(X_LANES)) begin
            s1_state_r <= S1_MERGE;
          end
        end
        S1_MERGE:  s1_state_r <= S1_WALK;
        S1_WALK: begin
          if (left1_r == '0 && (!bundle_valid_r || i_bundle_ready)) begin
            s1_state_r <= S1_HOLD;
          end
        end
        S1_HOLD: begin
          if (i_advance) begin
            s1_state_r <= S1_FREE;
          end
        end
        default:   s1_state_r <= S1_FREE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_state_r == S1_START) begin
      position_r <= position0;
    end else if (s1_state_r == S1_GENERATE) begin
      position_r <= lane_position[X_LANES];
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_state_r == S1_GENERATE) begin
      found_r <= lane_bundle;
    end
  end

  // stage 1 mask, the walk clears each bit it takes and leaves the mask empty
  assign decode_index = (s1_state_r == S1_WALK) ? first_index : found_r[0];

  for (genvar position = 0; position < BUNDLE_MAX; position++) begin : g_mask1
    logic hit;

    assign hit = (decode_index == BUNDLE_W'(position));
    assign mask1_nxt[position] = (mask1_r[position] && !(bundle_load && hit))
        || (found_valid_r[0] && hit)
        || (found_valid_r[1] && found_r[1] == BUNDLE_W'(position));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask1_r <= '0;
    end else begin
      mask1_r <= mask1_nxt;
    end
  end

  // bundle walk
  sop_cfe_map_first #(
      .WIDTH(BUNDLE_MAX)
  ) u_first (
      .i_bits (mask1_r),
      .o_found(first_found),
      .o_index(first_index)
  );

  assign bundle_load = (s1_state_r == S1_WALK) && left1_r != '0 && (!bundle_valid_r || i_bundle_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bundle_valid_r <= 1'b0;
      left1_r        <= '0;
    end else begin
      if (s1_state_r == S1_MERGE) begin
        left1_r <= count_r;
      end else if (bundle_load) begin
        left1_r <= left1_r - 1'b1;
      end
      if (bundle_load) begin
        bundle_valid_r <= 1'b1;
      end else if (i_bundle_ready) begin
        bundle_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (bundle_load) begin
      bundle_r      <= first_index;
      bundle_last_r <= (left1_r == COUNT_W'(1));
    end
  end

  assign o_bundle_valid = bundle_valid_r;
  assign o_bundle       = bundle_r;
  assign o_bundle_last  = bundle_last_r;

  // the walked bundles go to the list for the RB walk, the halves swap on advance
  assign advance        = i_advance && (s1_state_r == S1_HOLD);
  assign list_wr_en     = bundle_load;
  assign list_wr_addr   = {half1_r, LIST_INDEX_W'(count_r - left1_r)};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half1_r <= 1'b0;
    end else if (advance) begin
      half1_r <= !half1_r;
    end
  end

  sop_ram_1r1w #(
      .DEPTH(1 << LIST_ADDR_W),
      .WIDTH(BUNDLE_W)
  ) u_list (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (list_wr_en),
      .i_wr_addr(list_wr_addr),
      .i_wr_data(first_index),
      .i_wr_mask('1),
      .i_rd_en  (list_rd_en),
      .i_rd_addr(list_rd_addr),
      .o_rd_data(list_rd_word)
  );

  always_ff @(posedge i_clk) begin
    list_rd_data_r <= list_rd_word;
  end

  // list reads for every symbol in turn, as long as the queue has room for them
  assign list_rd_en   = fetch2_r && (int'(queue_count) + int'(list_pending_r[0]) + int'(list_pending_r[1]) < QUEUE_DEPTH);
  assign list_rd_addr = {half2_r, fetch_index_r};
  assign fetch_end    = (fetch_index_r == LIST_INDEX_W'(count2_r - 1'b1)) && (fetch_pass_r == duration2_r - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch2_r       <= 1'b0;
      list_pending_r <= '0;
    end else begin
      if (advance) begin
        fetch2_r <= 1'b1;
      end else if (list_rd_en && fetch_end) begin
        fetch2_r <= 1'b0;
      end
      list_pending_r <= {list_pending_r[0], list_rd_en};
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      half2_r       <= half1_r;
      fetch_index_r <= '0;
      fetch_pass_r  <= '0;
    end else if (list_rd_en) begin
      if (fetch_index_r == LIST_INDEX_W'(count2_r - 1'b1)) begin
        fetch_index_r <= '0;
        fetch_pass_r  <= fetch_pass_r + 1'b1;
      end else begin
        fetch_index_r <= fetch_index_r + 1'b1;
      end
    end
  end

  sop_fifo #(
      .WIDTH(BUNDLE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (list_pending_r[READ_LATENCY-1]),
      .i_push_data(list_rd_data_r),
      .i_pop      (queue_pop),
      .o_head     (queue_head),
      .o_empty    (queue_empty),
      .o_full     (queue_full),
      .o_count    (queue_count)
  );

  // RB walk, REG rb DURATION + s = bundle L + i DURATION + s
  always_comb begin
    case ({
      bundle_size_r, duration_r
    })
      {3'd2, 2'd1} : rbs_per_bundle = 3'd2;
      {3'd6, 2'd1} : rbs_per_bundle = 3'd6;
      {3'd6, 2'd2} : rbs_per_bundle = 3'd3;
      {3'd6, 2'd3} : rbs_per_bundle = 3'd2;
      default:       rbs_per_bundle = 3'd1;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      bundle_size2_r <= bundle_size_r;
      duration2_r    <= duration_r;
      rbs2_r         <= rbs_per_bundle;
      count2_r       <= count_r;
    end
  end

  assign walk2_bundle = (rb2_r == '0) ? queue_head : current2_r;

  always_comb begin
    case (bundle_size2_r)
      3'd2:    walk2_base = REG_W'(walk2_bundle) << 1;
      3'd3:    walk2_base = REG_W'(walk2_bundle) + (REG_W'(walk2_bundle) << 1);
      default: walk2_base = (REG_W'(walk2_bundle) << 1) + (REG_W'(walk2_bundle) << 2);
    endcase
  end

  assign rb2_end     = (rb2_r == rbs2_r - 1'b1);
  assign pass2_end   = rb2_end && (left2_r == COUNT_W'(1));
  assign walk2_end   = pass2_end && (symbol2_r == duration2_r - 1'b1);
  assign rb_load     = walk2_r && (!rb_valid_r || i_rb_ready) && (rb2_r != '0 || !queue_empty);
  assign queue_pop   = rb_load && (rb2_r == '0);
  assign stage2_idle = !walk2_r && !rb_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk2_r    <= 1'b0;
      rb_valid_r <= 1'b0;
    end else begin
      if (advance) begin
        walk2_r <= 1'b1;
      end else if (rb_load && walk2_end) begin
        walk2_r <= 1'b0;
      end
      if (rb_load) begin
        rb_valid_r <= 1'b1;
      end else if (i_rb_ready) begin
        rb_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      left2_r   <= count_r;
      rb2_r     <= '0;
      symbol2_r <= '0;
      offset2_r <= '0;
      slot2_r   <= '0;
    end else if (rb_load) begin
      current2_r <= walk2_bundle;
      if (rb2_end) begin
        rb2_r <= '0;
        if (pass2_end) begin
          left2_r   <= count2_r;
          symbol2_r <= symbol2_r + 1'b1;
          offset2_r <= OFFSET_W'(symbol2_r) + 1'b1;
          slot2_r   <= '0;
        end else begin
          left2_r   <= left2_r - 1'b1;
          offset2_r <= OFFSET_W'(symbol2_r);
          slot2_r   <= slot2_r + 1'b1;
        end
      end else begin
        rb2_r     <= rb2_r + 1'b1;
        offset2_r <= offset2_r + OFFSET_W'(duration2_r);
        slot2_r   <= slot2_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rb_load) begin
      rb_reg_r  <= walk2_base + REG_W'(offset2_r);
      rb_slot_r <= slot2_r;
      rb_last_r <= walk2_end;
    end
  end

  assign o_rb_valid = rb_valid_r;
  assign o_rb_reg   = rb_reg_r;
  assign o_rb_slot  = rb_slot_r;
  assign o_rb_last  = rb_last_r;

`ifndef SYNTHESIS
  int   bundles_sent;
  int   entries_sent;
  int   entries_expected;
  logic walk_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bundles_sent     <= 0;
      entries_sent     <= 0;
      entries_expected <= 0;
      walk_start       <= 1'b0;
    end else begin
      walk_start <= (s1_state_r == S1_MERGE);
      if (o_map_ready && i_map_valid) begin
        bundles_sent <= 0;
      end else if (o_bundle_valid && i_bundle_ready) begin
        bundles_sent <= bundles_sent + 1;
      end
      if (advance) begin
        entries_sent     <= 0;
        entries_expected <= CCE_REGS << al_log_r;
      end else if (o_rb_valid && i_rb_ready) begin
        entries_sent <= entries_sent + 1;
      end
    end
  end

  a_map_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_map_valid && !o_map_ready |=> i_map_valid && $stable(
      i_map_job
  ));
  a_bundle_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bundle_valid && !i_bundle_ready |=> o_bundle_valid && $stable(
      o_bundle
  ) && $stable(
      o_bundle_last
  ));
  a_rb_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rb_valid && !i_rb_ready |=> o_rb_valid && $stable(
      {o_rb_reg, o_rb_slot, o_rb_last}
  ));
  a_advance_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_advance |-> s1_state_r == S1_FREE || (s1_state_r == S1_HOLD && stage2_idle));
  a_walk_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bundle_load |-> first_found);
  a_bundle_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bundle_valid && i_bundle_ready |-> o_bundle_last == (bundles_sent + 1 == int'(count_r)));
  a_mask_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_map_ready |-> mask1_r == '0);
  a_mask_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_start |-> $countones(
      mask1_r
  ) == int'(count_r));
  a_entry_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rb_valid && i_rb_ready |-> o_rb_last == (entries_sent + 1 == entries_expected));
  a_bundle_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_state_r == S1_GENERATE && interleaved_r |-> position_r < V_W'(nbundle_r));
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) list_pending_r[READ_LATENCY-1] |-> !queue_full);
  a_queue_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) advance |-> queue_empty && list_pending_r == '0);
`endif

endmodule
