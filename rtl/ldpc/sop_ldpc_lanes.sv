module sop_ldpc_lanes
  import sop_ldpc_pkg::*;
(
    input logic           i_clk,
    input logic           i_rst_n,
    input logic           i_start,
    input logic [Z_W-1:0] i_z,

    // phase 1, APP vector three cycles after its issue
    input logic                               i_issue_valid,
    input lane_issue_t                        i_issue,
    input logic        [LANES-1:0][APP_W-1:0] i_app,

    // phase 2, new APP vector two cycles after its write
    input  logic                               i_write_valid,
    input  lane_write_t                        i_write,
    output logic        [LANES-1:0][APP_W-1:0] o_app_new,

    // stop rule
    output logic o_parity_valid,
    output logic o_parity_ok,
    output logic o_flip_valid,
    output logic o_flip
);

  localparam int FIFO_DEPTH = 64;
  localparam int FIFO_ADDR_W = $clog2(FIFO_DEPTH);
  localparam int FIFO_W = LANES * (APP_W + 1);
  localparam int HARD_LSB = LANES * APP_W;
  localparam int GROUP_BITS = $clog2(GROUP_LANES);
  localparam int SIGN_BANK_DEPTH = 128;
  localparam int SIGN_BANK_W = $clog2(SIGN_BANK_DEPTH);
  localparam int SIGN_BANKS = (EDGES_MAX + SIGN_BANK_DEPTH - 1) / SIGN_BANK_DEPTH;

  // issue pipeline, one stage a cycle from I+1 to V
  logic                                        issue_d1_valid_r;
  lane_issue_t                                 issue_d1_r;
  logic                                        issue_d2_valid_r;
  logic        [     EDGE_W-1:0]               issue_d2_index_r;
  logic        [      POS_W-1:0]               issue_d2_pos_r;
  logic                                        issue_d2_first_r;
  logic                                        issue_d2_last_r;
  logic                                        issue_d2_iter0_r;
  logic                                        v_valid_r;
  logic                                        v_last_r;

  // write pipeline, P+1
  logic                                        write_d1_valid_r;
  logic        [     EDGE_W-1:0]               write_d1_index_r;
  logic        [    LAYER_W-1:0]               write_d1_layer_r;
  logic                                        write_d1_last_r;

  // V2C FIFO
  logic        [  FIFO_ADDR_W:0]               fifo_wr_ptr_r;
  logic        [  FIFO_ADDR_W:0]               fifo_rd_ptr_r;
  logic        [     FIFO_W-1:0]               fifo_wr_data;
  logic        [     FIFO_W-1:0]               fifo_rd_data;

  // layer storage in the lanes
  logic                                        track_full_r;
  logic                                        queued_full_r;
  logic                                        head_full_r;
  logic                                        head_load;
  logic                                        queued_load;
  logic                                        layer_end;
  logic                                        layer_release;

  // record and sign memories
  logic                                        record_read;
  logic                                        record_write;
  logic                                        record_done_r;
  logic        [    LAYER_W-1:0]               record_addr;
  logic        [      LANES-1:0][RECORD_W-1:0] record_wr_data;
  logic        [      LANES-1:0][RECORD_W-1:0] record_rd_data;
  logic                                        old_load;
  logic                                        sign_read;
  logic        [      LANES-1:0]               sign_wr_data;
  logic        [ SIGN_BANKS-1:0]               sign_bank_r;
  logic        [ SIGN_BANKS-1:0][   LANES-1:0] sign_bank_data;
  logic        [      LANES-1:0]               sign_rd_data;

  // gated clocks of the lane state
  logic                                        old_clk;
  logic                                        track_clk;
  logic                                        head_clk;
  logic                                        queued_clk;

  // lane results
  logic        [      LANES-1:0]               lane_used;
  logic        [GROUP_LANES-1:0]               part_used;
  logic        [      LANES-1:0][   APP_W-1:0] lane_v2c;
  logic        [      LANES-1:0]               lane_parity;
  logic        [      LANES-1:0]               lane_flip;
  logic                                        parity_valid_r;
  logic                                        parity_ok_r;
  logic                                        flip_valid_r;
  logic                                        flip_r;

  // issue and write pipelines
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      issue_d1_valid_r <= 1'b0;
      issue_d2_valid_r <= 1'b0;
      v_valid_r        <= 1'b0;
      write_d1_valid_r <= 1'b0;
    end else begin
      issue_d1_valid_r <= i_issue_valid;
      issue_d2_valid_r <= issue_d1_valid_r;
      v_valid_r        <= issue_d2_valid_r;
      write_d1_valid_r <= i_write_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    issue_d1_r       <= i_issue;
    issue_d2_index_r <= issue_d1_r.index;
    issue_d2_pos_r   <= issue_d1_r.pos;
    issue_d2_first_r <= issue_d1_r.first;
    issue_d2_last_r  <= issue_d1_r.last;
    issue_d2_iter0_r <= issue_d1_r.iter0;
    v_last_r         <= issue_d2_last_r;
    write_d1_index_r <= i_write.index;
    write_d1_layer_r <= i_write.layer;
    write_d1_last_r  <= i_write.last;
  end

  // memory reads ahead of V, the record at I+1 and the edge signs at I+2
  assign record_read = issue_d1_valid_r && issue_d1_r.first && !issue_d1_r.iter0;
  assign old_load = issue_d2_valid_r && issue_d2_first_r && !issue_d2_iter0_r;
  assign sign_read = issue_d2_valid_r && !issue_d2_iter0_r;

  // The record of a layer is written at one of its own phase-2 edges. A record read
  // takes the port first, and at most two layers can start during the phase 2 of
  // one layer, so a layer of three or more edges always finds a free cycle.
  assign record_write = write_d1_valid_r && !record_done_r && !record_read;
  assign record_addr = record_read ? issue_d1_r.layer : write_d1_layer_r;

  // Layer storage: a tracking set at V, one finished layer queued and the head layer in
  // phase 2. A finished layer enters the queue at its last V when the queue is free or
  // moves up in that cycle, and otherwise waits in the tracking set. It can wait only
  // while three layers are in flight, when no V happens before the head is released, so
  // the tracking set is idle when it moves.
  assign layer_end = v_valid_r && v_last_r;
  assign layer_release = write_d1_valid_r && write_d1_last_r;
  assign head_load = queued_full_r && (!head_full_r || layer_release);
  assign queued_load = (layer_end || track_full_r) && (!queued_full_r || head_load);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      track_full_r  <= 1'b0;
      queued_full_r <= 1'b0;
      head_full_r   <= 1'b0;
      record_done_r <= 1'b0;
    end else begin
      track_full_r  <= (track_full_r || layer_end) && !queued_load;
      queued_full_r <= queued_load || (queued_full_r && !head_load);
      head_full_r   <= head_load || (head_full_r && !layer_release);
      record_done_r <= (record_done_r || record_write) && !layer_release;
    end
  end

  // V2C FIFO, each entry with the hard decisions at V for the flip check
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      fifo_wr_ptr_r <= '0;
      fifo_rd_ptr_r <= '0;
    end else begin
      if (v_valid_r) begin
        fifo_wr_ptr_r <= fifo_wr_ptr_r + 1'b1;
      end
      if (i_write_valid) begin
        fifo_rd_ptr_r <= fifo_rd_ptr_r + 1'b1;
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_fifo_data
    assign fifo_wr_data[lane*APP_W+:APP_W] = lane_v2c[lane];
    assign fifo_wr_data[HARD_LSB+lane] = i_app[lane][APP_W-1];
    assign sign_wr_data[lane] = fifo_rd_data[lane*APP_W+APP_W-1];
  end

  sop_ram_1r1w #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(FIFO_W)
  ) u_fifo (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (v_valid_r),
      .i_wr_addr(fifo_wr_ptr_r[FIFO_ADDR_W-1:0]),
      .i_wr_data(fifo_wr_data),
      .i_wr_mask('1),
      .i_rd_en  (i_write_valid),
      .i_rd_addr(fifo_rd_ptr_r[FIFO_ADDR_W-1:0]),
      .o_rd_data(fifo_rd_data)
  );

  // Edge signs, written from the FIFO one cycle after P. The banks are selected here by a
  // registered one-hot and-or of one cell a lane, because the row multiplexer of the tiled
  // wrapper costs about four.
  for (genvar bank = 0; bank < SIGN_BANKS; bank++) begin : g_sign_bank
    logic wr_hit;
    logic rd_hit;

    assign wr_hit = write_d1_valid_r && write_d1_index_r[EDGE_W-1:SIGN_BANK_W] == bank;
    assign rd_hit = sign_read && issue_d2_index_r[EDGE_W-1:SIGN_BANK_W] == bank;

    sop_ram_1r1w #(
        .DEPTH(SIGN_BANK_DEPTH),
        .WIDTH(LANES)
    ) u_sign (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_wr_en  (wr_hit),
        .i_wr_addr(write_d1_index_r[SIGN_BANK_W-1:0]),
        .i_wr_data(sign_wr_data),
        .i_wr_mask('1),
        .i_rd_en  (rd_hit),
        .i_rd_addr(issue_d2_index_r[SIGN_BANK_W-1:0]),
        .o_rd_data(sign_bank_data[bank])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sign_bank_r[bank] <= 1'b0;
      end else begin
        sign_bank_r[bank] <= rd_hit;
      end
    end
  end

  always_comb begin
    sign_rd_data = '0;
    for (int bank = 0; bank < SIGN_BANKS; bank++) begin
      sign_rd_data |= sign_bank_data[bank] & {LANES{sign_bank_r[bank]}};
    end
  end

  sop_ram_1rw #(
      .DEPTH(LAYERS_MAX),
      .WIDTH(LANES * RECORD_W)
  ) u_record (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (record_read || record_write),
      .i_wr     (!record_read),
      .i_addr   (record_addr),
      .i_wr_data(record_wr_data),
      .o_rd_data(record_rd_data)
  );

  // clock gates of the lane state
  sop_clock_gate u_old_gate (
      .i_clk    (i_clk),
      .i_en     (old_load),
      .i_test_en(1'b0),
      .o_clk    (old_clk)
  );

  sop_clock_gate u_track_gate (
      .i_clk    (i_clk),
      .i_en     (v_valid_r),
      .i_test_en(1'b0),
      .o_clk    (track_clk)
  );

  sop_clock_gate u_head_gate (
      .i_clk    (i_clk),
      .i_en     (head_load),
      .i_test_en(1'b0),
      .o_clk    (head_clk)
  );

  sop_clock_gate u_queued_gate (
      .i_clk    (i_clk),
      .i_en     (queued_load),
      .i_test_en(1'b0),
      .o_clk    (queued_clk)
  );

  // lanes below Z, from a compare per group and one per lane of a group
  for (genvar group = 0; group < GROUPS; group++) begin : g_used
    localparam int GROUP_Z_W = Z_W - GROUP_BITS;

    logic group_full;
    logic group_part;

    assign group_full = GROUP_Z_W'(group) < i_z[Z_W-1:GROUP_BITS];
    assign group_part = GROUP_Z_W'(group) == i_z[Z_W-1:GROUP_BITS];

    for (genvar lane = 0; lane < GROUP_LANES; lane++) begin : g_lane
      assign lane_used[group*GROUP_LANES+lane] = group_full || (group_part && part_used[lane]);
    end
  end

  for (genvar lane = 0; lane < GROUP_LANES; lane++) begin : g_part_used
    assign part_used[lane] = (GROUP_BITS + 1)'(lane) < {1'b0, i_z[GROUP_BITS-1:0]};
  end

  // lanes, in groups with their own copies of the lane controls
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    localparam int FIRST = group * GROUP_LANES;

    logic [GROUP_LANES-1:0][APP_W-1:0] group_v2c;
    logic [GROUP_LANES-1:0]            group_hard;

    for (genvar lane = 0; lane < GROUP_LANES; lane++) begin : g_fifo_lane
      assign group_v2c[lane]  = fifo_rd_data[(FIRST+lane)*APP_W+:APP_W];
      assign group_hard[lane] = fifo_rd_data[HARD_LSB+FIRST+lane];
    end

    sop_ldpc_lanes_group u_group (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_old_clk      (old_clk),
        .i_track_clk    (track_clk),
        .i_head_clk     (head_clk),
        .i_queued_clk   (queued_clk),
        .i_pre_valid    (issue_d2_valid_r),
        .i_pre_pos      (issue_d2_pos_r),
        .i_pre_first    (issue_d2_first_r),
        .i_pre_old_valid(!issue_d2_iter0_r),
        .i_pre_write_pos(i_write.pos),
        .i_old_record   (record_rd_data[FIRST+:GROUP_LANES]),
        .i_app          (i_app[FIRST+:GROUP_LANES]),
        .i_old_sign     (sign_rd_data[FIRST+:GROUP_LANES]),
        .o_v2c          (lane_v2c[FIRST+:GROUP_LANES]),
        .o_parity       (lane_parity[FIRST+:GROUP_LANES]),
        .i_v2c          (group_v2c),
        .i_hard         (group_hard),
        .o_record       (record_wr_data[FIRST+:GROUP_LANES]),
        .o_app_new      (o_app_new[FIRST+:GROUP_LANES]),
        .o_flip         (lane_flip[FIRST+:GROUP_LANES])
    );
  end

  // parity at V_last + 1, flip at W
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      parity_valid_r <= 1'b0;
      parity_ok_r    <= 1'b0;
      flip_valid_r   <= 1'b0;
      flip_r         <= 1'b0;
    end else begin
      parity_valid_r <= layer_end;
      if (layer_end) begin
        parity_ok_r <= (lane_parity & lane_used) == '0;
      end
      flip_valid_r <= write_d1_valid_r;
      if (write_d1_valid_r) begin
        flip_r <= (lane_flip & lane_used) != '0;
      end
    end
  end

  assign o_parity_valid = parity_valid_r;
  assign o_parity_ok = parity_ok_r;
  assign o_flip_valid = flip_valid_r;
  assign o_flip = flip_r;

`ifndef SYNTHESIS
  logic [FIFO_ADDR_W:0] fifo_fill;
  logic                 v_first_r;
  logic [          1:0] write_d1_slot_r;
  logic                 write_d1_first_r;
  logic [          1:0] issue_d2_slot_r;
  logic [          1:0] v_slot_r;
  logic [          1:0] track_slot_r;
  logic [          1:0] head_slot_r;
  logic [          1:0] queued_slot_r;
  logic [          3:0] busy_r;
  logic [          3:0] phase1_done_r;

  assign fifo_fill = fifo_wr_ptr_r - fifo_rd_ptr_r;

  // core slots, busy from the first issue to the last write and done with phase 1 after V_last
  always_ff @(posedge i_clk) begin
    issue_d2_slot_r  <= issue_d1_r.slot;
    v_slot_r         <= issue_d2_slot_r;
    v_first_r        <= issue_d2_first_r;
    write_d1_slot_r  <= i_write.slot;
    write_d1_first_r <= i_write.first;
    if (v_valid_r && v_first_r) begin
      track_slot_r <= v_slot_r;
    end
    if (head_load) begin
      head_slot_r <= queued_slot_r;
    end
    if (queued_load) begin
      queued_slot_r <= track_slot_r;
    end
    if (!i_rst_n || i_start) begin
      busy_r        <= '0;
      phase1_done_r <= '0;
    end else begin
      for (int slot = 0; slot < 4; slot++) begin
        if (i_issue_valid && i_issue.first && i_issue.slot == 2'(slot)) begin
          busy_r[slot] <= 1'b1;
        end else if (layer_release && write_d1_slot_r == 2'(slot)) begin
          busy_r[slot] <= 1'b0;
        end
        if (layer_end && v_slot_r == 2'(slot)) begin
          phase1_done_r[slot] <= 1'b1;
        end else if (layer_release && write_d1_slot_r == 2'(slot)) begin
          phase1_done_r[slot] <= 1'b0;
        end
      end
    end
  end

  a_no_traffic_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> !i_issue_valid && !i_write_valid);
  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      v_valid_r |-> int'(fifo_fill) < FIFO_DEPTH);
  a_fifo_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write_valid |-> fifo_fill != '0);
  a_slot_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_valid |-> i_issue.slot != 2'd3);
  a_at_most_three_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(busy_r) <= 3);
  a_first_issue_to_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid && i_issue.first |-> !busy_r[i_issue.slot]);
  a_write_after_phase1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_valid |-> phase1_done_r[i_write.slot]);
  a_write_in_layer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_d1_valid_r |-> head_full_r && head_slot_r == write_d1_slot_r);
  a_head_loaded_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_d1_valid_r && write_d1_first_r |-> !head_load);
  a_tracking_not_overwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) v_valid_r |-> !track_full_r);
  a_record_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      layer_release |-> record_done_r || record_write);
  a_record_fresh_at_first_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_d1_valid_r && write_d1_first_r |-> !record_done_r);
  a_fifo_fill_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(fifo_fill) <= FIFO_DEPTH);
  a_idle_after_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> !o_parity_valid && !o_flip_valid);
`endif

endmodule
