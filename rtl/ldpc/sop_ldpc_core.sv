module sop_ldpc_core
  import sop_ldpc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // code block
    input  logic     i_dec_start,
    input  dec_cfg_t i_dec_cfg,
    output logic     o_dec_done,

    // loader writes
    input logic      i_load_valid,
    input app_load_t i_load,

    // edge sequence
    output logic  o_graph_start,
    output logic  o_graph_stop,
    input  logic  i_edge_valid,
    output logic  o_edge_ready,
    input  edge_t i_edge,

    // shift network
    output logic                        o_shift_valid,
    output logic [  Z_W-1:0]            o_shift_z,
    output logic [  Z_W-1:0]            o_shift_delta,
    output logic [LANES-1:0][APP_W-1:0] o_shift_data,
    input  logic                        i_shift_valid,
    input  logic [LANES-1:0][APP_W-1:0] i_shift_data,

    // lanes
    output logic                               o_lane_start,
    output logic                               o_lane_issue_valid,
    output lane_issue_t                        o_lane_issue,
    output logic                               o_lane_write_valid,
    output lane_write_t                        o_lane_write,
    input  logic        [LANES-1:0][APP_W-1:0] i_lane_app,
    input  logic                               i_lane_parity_valid,
    input  logic                               i_lane_parity_ok,
    input  logic                               i_lane_flip_valid,
    input  logic                               i_lane_flip,

    // hard decisions of the information columns
    output logic              o_hd_valid,
    input  logic              i_hd_ready,
    output logic [ LANES-1:0] o_hd,
    output logic              o_hd_last,
    output logic [ITER_W-1:0] o_iterations,
    output logic              o_stop_met
);

  localparam int SLOTS = 3;
  localparam int SLOT_W = 2;
  localparam int REPLAY_DEPTH = 64;
  localparam int REPLAY_COUNT_W = $clog2(REPLAY_DEPTH + 1);
  localparam int REPLAY_MAX = SLOTS * DEGREE_MAX;
  localparam int READ_STAGES = ISSUE_TO_APP;
  localparam int PARITY_STAGES = ISSUE_TO_APP + 1;
  localparam int READY_W = 2;
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(SLOTS - 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_DECODE,
    ST_DRAIN,
    ST_READ
  } state_e;

  typedef struct packed {
    lane_write_t      write;
    logic [COL_W-1:0] col;
    logic [Z_W-1:0]   shift;
    logic             iter_last;
  } replay_t;

  typedef struct packed {
    logic              valid;
    logic [COL_W-1:0]  col;
    logic [Z_W-1:0]    shift;
    logic [SLOT_W-1:0] slot;
    logic              last;
    logic              iter_last;
  } writeback_t;

  // control and settings
  state_e                                          state_r;
  state_e                                          state_nxt;
  logic                                            decoding;
  logic                                            dec_start;
  logic       [           Z_W-1:0]                 z_r;
  logic       [        ITER_W-1:0]                 iter_max_r;
  logic       [    INFO_COL_W-1:0]                 info_cols_r;
  logic                                            start_r;
  logic                                            graph_stop_r;
  logic                                            done_r;

  // issue
  logic                                            stage_valid_r;
  edge_t                                           stage_r;
  logic                                            stage_load;
  logic       [          COLS-1:0]                 marked_r;
  logic       [          COLS-1:0]                 marked_nxt;
  logic       [         SLOTS-1:0]                 slot_busy_r;
  logic       [         SLOTS-1:0]                 slot_busy_nxt;
  logic       [        SLOT_W-1:0]                 slot_next_r;
  logic       [        SLOT_W-1:0]                 slot_cur_r;
  logic       [        SLOT_W-1:0]                 issue_slot;
  logic       [        ITER_W-1:0]                 issue_iter_r;
  logic                                            slot_ok;
  logic                                            issue;
  logic       [ PARITY_STAGES-1:0]                 last_pipe_r;
  logic       [ PARITY_STAGES-1:0]                 last_iter_pipe_r;

  // APP memory and rotation
  logic                                            app_rd_en;
  logic       [         COL_W-1:0]                 app_rd_addr;
  logic       [         COL_W-1:0]                 app_addr_r;
  logic       [   LANES*APP_W-1:0]                 app_rd_data;
  logic                                            app_wr_en;
  logic       [         COL_W-1:0]                 app_wr_addr;
  logic       [   LANES*APP_W-1:0]                 app_wr_data;
  logic       [   LANES*APP_W-1:0]                 app_wr_mask;
  logic                                            load_valid_r;
  logic       [         COL_W-1:0]                 load_col_r;
  logic                                            load_clk;
  logic       [   GROUP_LANES-1:0][     APP_W-1:0] load_data_r;
  logic       [        GROUPS-1:0]                 group_en_r;
  logic       [         COL_W-1:0]                 app_addr_nxt;
  logic       [          COLS-1:0]                 written_r;
  logic                                            rotation_hit;
  logic                                            rotation_hit_r;
  logic       [           Z_W-1:0]                 rotation_bypass_r;
  logic       [           Z_W-1:0]                 rotation_rd_data;
  logic       [           Z_W-1:0]                 shift_sel;
  logic       [           Z_W-1:0]                 rotation_sel;
  logic       [             Z_W:0]                 delta_diff;
  logic       [           Z_W-1:0]                 delta_nxt;
  logic       [           Z_W-1:0]                 delta_r;
  logic                                            shift_valid_r;
  logic       [   READ_STAGES-1:0]                 decode_pipe_r;

  // phase 2 and write-back
  replay_t                                         replay_in;
  replay_t                                         head;
  logic                                            replay_empty;
  logic       [REPLAY_COUNT_W-1:0]                 replay_count;
  logic       [       READY_W-1:0]                 ready_layers_r;
  logic       [       READY_W-1:0]                 ready_layers_nxt;
  logic                                            phase2_ready;
  logic                                            pop;
  writeback_t                                      wb_nxt;
  writeback_t [  WRITE_TO_APP-1:0]                 wb_r;
  writeback_t                                      wb;
  logic                                            wb_live;

  // stop rule
  logic       [        ITER_W-1:0]                 iter_write_r;
  logic       [               1:0]                 parity_ok_r;
  logic       [               1:0]                 parity_ok_nxt;
  logic                                            flip_r;
  logic                                            flip_now;
  logic                                            decide;
  logic                                            iter_met;
  logic                                            iter_final;
  logic                                            stop;
  logic       [        ITER_W-1:0]                 iterations_r;
  logic                                            stop_met_r;

  // readout
  logic       [    INFO_COL_W-1:0]                 read_col_r;
  logic       [    INFO_COL_W-1:0]                 read_col_nxt;
  logic       [    INFO_COL_W-1:0]                 expect_col_r;
  logic       [   READ_STAGES-1:0]                 read_pipe_r;
  logic       [   READ_STAGES-1:0][INFO_COL_W-1:0] read_col_pipe_r;
  logic                                            read_issue;
  logic                                            arrive;
  logic                                            hd_free;
  logic                                            capture;
  logic                                            rewind;
  logic                                            hd_valid_r;
  logic                                            hd_last_r;
  logic                                            hd_clk;
  logic       [         LANES-1:0]                 hd_r;
  logic                                            done;

  assign decoding  = (state_r == ST_DECODE);
  assign dec_start = i_dec_start && (state_r == ST_IDLE);

  // code block sequence
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE:   if (dec_start) state_nxt = ST_DECODE;
      ST_DECODE: if (stop) state_nxt = ST_DRAIN;
      ST_DRAIN:  if (decode_pipe_r == '0) state_nxt = ST_READ;
      ST_READ:   if (done) state_nxt = ST_IDLE;
      default:   state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      z_r          <= '0;
      iter_max_r   <= '0;
      info_cols_r  <= '0;
      start_r      <= 1'b0;
      graph_stop_r <= 1'b0;
      done_r       <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      start_r      <= dec_start;
      graph_stop_r <= (state_r == ST_DRAIN) && (decode_pipe_r == '0);
      done_r       <= done;
      if (dec_start) begin
        z_r         <= i_dec_cfg.z;
        iter_max_r  <= i_dec_cfg.iter_max;
        info_cols_r <= i_dec_cfg.info_cols;
      end
    end
  end

  // the base graph and set index only select the graph's table
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SET_W:0] unused_cfg;
  assign unused_cfg = {i_dec_cfg.bg2, i_dec_cfg.set};
  /* verilator lint_on UNUSEDSIGNAL */

  assign o_graph_start = start_r;
  assign o_lane_start = start_r;
  assign o_graph_stop = graph_stop_r;
  assign o_dec_done = done_r;

  // issue
  // The graph's edge waits in a stage register, so the ready and the column check
  // depend on flops only.
  assign slot_ok = !stage_r.first || !slot_busy_r[slot_next_r];
  assign issue = decoding && stage_valid_r && !marked_r[stage_r.col] && slot_ok
      && (issue_iter_r != iter_max_r);
  assign o_edge_ready = decoding && (!stage_valid_r || issue);
  assign stage_load = i_edge_valid && o_edge_ready;
  assign issue_slot = stage_r.first ? slot_next_r : slot_cur_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else if (stage_load) begin
      stage_valid_r <= 1'b1;
    end else if (issue || !decoding) begin
      stage_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_load) begin
      stage_r <= i_edge;
    end
  end

  assign o_lane_issue_valid = issue;
  always_comb begin
    o_lane_issue       = '0;
    o_lane_issue.slot  = issue_slot;
    o_lane_issue.index = stage_r.index;
    o_lane_issue.layer = stage_r.layer;
    o_lane_issue.pos   = stage_r.pos;
    o_lane_issue.first = stage_r.first;
    o_lane_issue.last  = stage_r.last;
    o_lane_issue.iter0 = (issue_iter_r == '0);
  end

  // scoreboard and slots
  always_comb begin
    marked_nxt    = marked_r;
    slot_busy_nxt = slot_busy_r;
    if (wb.valid) begin
      marked_nxt[wb.col] = 1'b0;
      if (wb.last) begin
        slot_busy_nxt[wb.slot] = 1'b0;
      end
    end
    if (issue) begin
      marked_nxt[stage_r.col] = 1'b1;
      if (stage_r.first) begin
        slot_busy_nxt[slot_next_r] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || dec_start) begin
      marked_r         <= '0;
      slot_busy_r      <= '0;
      slot_next_r      <= '0;
      slot_cur_r       <= '0;
      issue_iter_r     <= '0;
      last_pipe_r      <= '0;
      last_iter_pipe_r <= '0;
    end else begin
      marked_r         <= marked_nxt;
      slot_busy_r      <= slot_busy_nxt;
      last_pipe_r      <= {last_pipe_r[PARITY_STAGES-2:0], issue && stage_r.last};
      last_iter_pipe_r <= {last_iter_pipe_r[PARITY_STAGES-2:0], issue_iter_r[0]};
      if (issue && stage_r.first) begin
        slot_cur_r  <= slot_next_r;
        slot_next_r <= (slot_next_r == LAST_SLOT) ? '0 : slot_next_r + 1'b1;
      end
      if (issue && stage_r.iter_last) begin
        issue_iter_r <= issue_iter_r + 1'b1;
      end
    end
  end

  // APP memory
  assign read_issue  = (state_r == ST_READ) && (read_col_r != info_cols_r);
  assign app_rd_en   = issue || read_issue;
  assign app_rd_addr = app_addr_r;

  // the read address comes from its own flop, because it drives every macro of the memory
  always_comb begin
    app_addr_nxt = app_addr_r;
    if (state_nxt == ST_READ) begin
      app_addr_nxt = COL_W'(read_col_nxt);
    end else if (stage_load) begin
      app_addr_nxt = i_edge.col;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      app_addr_r <= '0;
    end else begin
      app_addr_r <= app_addr_nxt;
    end
  end

  assign wb      = wb_r[WRITE_TO_APP-1];
  assign wb_live = wb.valid && decoding;
  // The loader's write is taken a cycle late, so the write mask of each group comes
  // from a flop. Every mask bit drives a macro pin, and a gate would drive them all.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_valid_r <= 1'b0;
      group_en_r   <= '1;
    end else begin
      load_valid_r <= i_load_valid;
      for (int group = 0; group < GROUPS; group++) begin
        group_en_r[group] <= !i_load_valid || i_load.group == GROUP_W'(group);
      end
    end
  end

  sop_clock_gate u_load_gate (
      .i_clk    (i_clk),
      .i_en     (i_load_valid),
      .i_test_en(1'b0),
      .o_clk    (load_clk)
  );

  always_ff @(posedge load_clk) begin
    load_col_r  <= i_load.col;
    load_data_r <= i_load.data;
  end

  assign app_wr_en   = wb_live || load_valid_r;
  assign app_wr_addr = decoding ? wb.col : load_col_r;
  assign app_wr_data = decoding ? i_lane_app : {GROUPS{load_data_r}};
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      app_wr_mask[group*GROUP_LANES*APP_W+:GROUP_LANES*APP_W] = {(GROUP_LANES * APP_W) {group_en_r[group]}};
    end
  end

  sop_ram_1r1w #(
      .DEPTH(COLS),
      .WIDTH(LANES * APP_W)
  ) u_app (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (app_wr_en),
      .i_wr_addr(app_wr_addr),
      .i_wr_data(app_wr_data),
      .i_wr_mask(app_wr_mask),
      .i_rd_en  (app_rd_en),
      .i_rd_addr(app_rd_addr),
      .o_rd_data(app_rd_data)
  );

  // rotation table
  // The table is read every cycle at the next APP read address, so its output lines up
  // with app_addr_r. A write to that column in the same cycle skips the read, because
  // the macro returns undefined data then, and the written shift is taken instead.
  // Columns not written since the decode start read as zero.
  assign rotation_hit = wb_live && wb.col == app_addr_nxt;

  sop_ram_1r1w #(
      .DEPTH(COLS),
      .WIDTH(Z_W)
  ) u_rotation (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (wb_live),
      .i_wr_addr(wb.col),
      .i_wr_data(wb.shift),
      .i_wr_mask('1),
      .i_rd_en  (!rotation_hit),
      .i_rd_addr(app_addr_nxt),
      .o_rd_data(rotation_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || dec_start) begin
      written_r <= '0;
    end else if (wb_live) begin
      written_r[wb.col] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rotation_hit_r <= 1'b0;
    end else begin
      rotation_hit_r <= rotation_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    rotation_bypass_r <= wb.shift;
  end

  always_comb begin
    rotation_sel = '0;
    if (rotation_hit_r) begin
      rotation_sel = rotation_bypass_r;
    end else if (written_r[app_rd_addr]) begin
      rotation_sel = rotation_rd_data;
    end
  end

  // delta of the read, the readout undoes the stored rotation
  assign shift_sel  = (state_r == ST_READ) ? '0 : stage_r.shift;
  assign delta_diff = {1'b0, shift_sel} - {1'b0, rotation_sel};
  assign delta_nxt  = delta_diff[Z_W] ? delta_diff[Z_W-1:0] + z_r : delta_diff[Z_W-1:0];

  // taken every cycle, because the read enable is slow with its macro load
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delta_r <= '0;
    end else begin
      delta_r <= delta_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || dec_start) begin
      shift_valid_r   <= 1'b0;
      decode_pipe_r   <= '0;
      read_pipe_r     <= '0;
      read_col_pipe_r <= '0;
    end else begin
      shift_valid_r   <= app_rd_en;
      decode_pipe_r   <= {decode_pipe_r[READ_STAGES-2:0], issue};
      read_pipe_r     <= {read_pipe_r[READ_STAGES-2:0], read_issue};
      read_col_pipe_r <= {read_col_pipe_r[READ_STAGES-2:0], read_col_r};
    end
  end

  assign o_shift_valid = shift_valid_r;
  assign o_shift_z     = z_r;
  assign o_shift_delta = delta_r;
  assign o_shift_data  = app_rd_data;

  // replay of the issued edges for phase 2
  always_comb begin
    replay_in             = '0;
    replay_in.write.slot  = issue_slot;
    replay_in.write.index = stage_r.index;
    replay_in.write.layer = stage_r.layer;
    replay_in.write.pos   = stage_r.pos;
    replay_in.write.first = stage_r.first;
    replay_in.write.last  = stage_r.last;
    replay_in.col         = stage_r.col;
    replay_in.shift       = stage_r.shift;
    replay_in.iter_last   = stage_r.iter_last;
  end

  sop_ldpc_core_replay #(
      .WIDTH($bits(replay_t)),
      .DEPTH(REPLAY_DEPTH)
  ) u_replay (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (dec_start),
      .i_push     (issue),
      .i_push_data(replay_in),
      .i_pop      (pop),
      .o_head     (head),
      .o_empty    (replay_empty),
      .o_count    (replay_count)
  );

  // a layer may write from the cycle after its last edge was at the lanes
  assign phase2_ready = (ready_layers_r != '0) || last_pipe_r[PARITY_STAGES-1];
  assign pop = decoding && phase2_ready;

  always_comb begin
    ready_layers_nxt = ready_layers_r;
    if (last_pipe_r[PARITY_STAGES-1] && !(pop && head.write.last)) begin
      ready_layers_nxt = ready_layers_r + 1'b1;
    end else if (!last_pipe_r[PARITY_STAGES-1] && pop && head.write.last) begin
      ready_layers_nxt = ready_layers_r - 1'b1;
    end
  end

  assign o_lane_write_valid = pop;
  assign o_lane_write       = head.write;

  always_comb begin
    wb_nxt           = '0;
    wb_nxt.valid     = pop;
    wb_nxt.col       = head.col;
    wb_nxt.shift     = head.shift;
    wb_nxt.slot      = head.write.slot;
    wb_nxt.last      = head.write.last;
    wb_nxt.iter_last = head.iter_last;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || dec_start) begin
      ready_layers_r <= '0;
      wb_r           <= '0;
    end else begin
      ready_layers_r <= ready_layers_nxt;
      wb_r           <= {wb_r[WRITE_TO_APP-2:0], wb_nxt};
    end
  end

  // stop rule
  // Phase 1 of the next iteration runs ahead of the decision. Its writes come after
  // the decision in write order, so a stop only has to drop the writes that follow.
  assign flip_now   = wb_live && i_lane_flip_valid && i_lane_flip;
  assign decide     = wb_live && wb.iter_last;
  assign iter_met   = parity_ok_r[iter_write_r[0]] && !flip_r && !flip_now;
  assign iter_final = (iter_write_r + 1'b1 == iter_max_r);
  assign stop       = decide && (iter_met || iter_final);

  always_comb begin
    parity_ok_nxt = parity_ok_r;
    if (decide) begin
      parity_ok_nxt[iter_write_r[0]] = 1'b1;
    end
    if (last_pipe_r[PARITY_STAGES-1] && !i_lane_parity_ok) begin
      parity_ok_nxt[last_iter_pipe_r[PARITY_STAGES-1]] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || dec_start) begin
      iter_write_r <= '0;
      parity_ok_r  <= '1;
      flip_r       <= 1'b0;
    end else begin
      parity_ok_r <= parity_ok_nxt;
      if (decide) begin
        iter_write_r <= iter_write_r + 1'b1;
        flip_r       <= 1'b0;
      end else if (flip_now) begin
        flip_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iterations_r <= '0;
      stop_met_r   <= 1'b0;
    end else if (stop) begin
      iterations_r <= iter_write_r + 1'b1;
      stop_met_r   <= iter_met;
    end
  end

  assign o_iterations = iterations_r;
  assign o_stop_met = stop_met_r;

  // readout
  // Columns are read ahead of the handshake. A column that arrives while the output
  // register is still held is dropped and read again, because the APP memory does
  // not change during the readout.
  assign arrive = (state_r == ST_READ) && read_pipe_r[READ_STAGES-1]
      && (read_col_pipe_r[READ_STAGES-1] == expect_col_r);
  assign hd_free = !hd_valid_r || i_hd_ready;
  assign capture = arrive && hd_free;
  assign rewind = arrive && !hd_free;
  assign done = hd_valid_r && i_hd_ready && hd_last_r;

  always_comb begin
    read_col_nxt = read_col_r;
    if (rewind) begin
      read_col_nxt = expect_col_r;
    end else if (read_issue) begin
      read_col_nxt = read_col_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || dec_start) begin
      read_col_r   <= '0;
      expect_col_r <= '0;
      hd_valid_r   <= 1'b0;
      hd_last_r    <= 1'b0;
    end else begin
      read_col_r <= read_col_nxt;
      if (capture) begin
        expect_col_r <= expect_col_r + 1'b1;
        hd_valid_r   <= 1'b1;
        hd_last_r    <= (expect_col_r + 1'b1 == info_cols_r);
      end else if (i_hd_ready) begin
        hd_valid_r <= 1'b0;
      end
    end
  end

  sop_clock_gate u_hd_gate (
      .i_clk    (i_clk),
      .i_en     (capture),
      .i_test_en(1'b0),
      .o_clk    (hd_clk)
  );

  always_ff @(posedge hd_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      hd_r[lane] <= i_shift_data[lane][APP_W-1];
    end
  end

  assign o_hd_valid = hd_valid_r;
  assign o_hd       = hd_r;
  assign o_hd_last  = hd_last_r;

`ifndef SYNTHESIS
  // rotation table against a flop copy of it
  logic [COLS-1:0][Z_W-1:0] rotation_copy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || dec_start) begin
      rotation_copy_r <= '0;
    end else if (wb_live) begin
      rotation_copy_r[wb.col] <= wb.shift;
    end
  end

  a_rotation_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      app_rd_en |-> rotation_sel == rotation_copy_r[app_rd_addr]);

  // scoreboard
  a_read_unmarked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      app_rd_en && decoding |-> !marked_r[app_rd_addr]);
  a_address_of_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decoding && stage_valid_r |-> app_addr_r == stage_r.col);
  a_address_of_readout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_READ |-> app_addr_r == COL_W'(read_col_r));
  a_write_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_live |-> marked_r[wb.col]);
  a_no_read_write_same_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      app_rd_en && app_wr_en |-> app_rd_addr != app_wr_addr);

  // slots
  a_first_issue_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && stage_r.first |-> !slot_busy_r[slot_next_r]);
  a_issue_busy_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && !stage_r.first |-> slot_busy_r[slot_cur_r]);
  a_slot_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(slot_next_r) < SLOTS && int'(slot_cur_r) < SLOTS);
  a_write_busy_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_live |-> slot_busy_r[wb.slot]);

  // queue bounds and phase 2 order
  a_replay_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(replay_count) <= REPLAY_MAX);
  a_ready_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(ready_layers_r) <= SLOTS);
  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> !replay_empty);
  a_speculation_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decoding |-> issue_iter_r == iter_write_r || issue_iter_r == iter_write_r + 1'b1);

  // lanes reports line up with the edges that caused them
  a_parity_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lane_parity_valid == last_pipe_r[PARITY_STAGES-1]);
  a_flip_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lane_flip_valid == wb.valid);
  a_parity_not_on_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && last_pipe_r[PARITY_STAGES-1] |-> last_iter_pipe_r[PARITY_STAGES-1] != iter_write_r[0]);
  a_shift_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_shift_valid == (decode_pipe_r[READ_STAGES-1] || read_pipe_r[READ_STAGES-1]));
  a_delta_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_shift_valid |-> o_shift_delta < o_shift_z);

  // handshakes
  a_hd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hd_valid && !i_hd_ready |=> o_hd_valid && $stable(
      o_hd
  ) && $stable(
      o_hd_last
  ));
  a_edge_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_edge_valid && !o_edge_ready && !o_graph_stop |=> i_edge_valid && $stable(
      i_edge
  ));
  a_edge_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_edge_valid |-> int'(i_edge.col) < COLS && i_edge.shift < z_r);

  // code block sequence
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_start |-> state_r == ST_IDLE);
  a_layers_for_speculation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_start |-> int'(i_dec_cfg.layers) >= SLOTS + 1 && i_dec_cfg.iter_max != '0
      && i_dec_cfg.info_cols != '0 && int'(i_dec_cfg.info_cols) <= INFO_COLS_MAX);
  a_load_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_valid |-> state_r == ST_IDLE && !i_dec_start);
  a_decode_write_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_live |-> group_en_r == '1);
  a_no_write_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      app_wr_en |-> decoding || state_r == ST_IDLE);
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dec_done |=> !o_dec_done);
  // once issue stops, the replay queue drains an edge a cycle and every mark and slot clears
  localparam int EDGE_WAIT_MAX = REPLAY_MAX + PARITY_STAGES + WRITE_TO_APP + 4;
  logic [7:0] edge_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !decoding || !stage_valid_r || issue) begin
      edge_wait_r <= '0;
    end else begin
      edge_wait_r <= edge_wait_r + 1'b1;
    end
  end

  a_edge_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(edge_wait_r) < EDGE_WAIT_MAX);
  a_idle_after_reset :
  assert property (@(posedge i_clk) $rose(
      i_rst_n
  ) |-> !o_hd_valid && !o_shift_valid && !o_lane_issue_valid && !o_lane_write_valid &&
      !o_lane_start && !o_graph_start && !o_graph_stop && !o_dec_done);
`endif

endmodule
