module sop_pathmem
  import sop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic           i_dec_start,
    input logic [K_W-1:0] i_dec_k,

    input  logic                   i_ptr_set_valid,
    input  logic     [N_LOG_W-1:0] i_ptr_set_level,
    output row_ptr_t               o_row_ptr,

    input logic       i_leaf_valid,
    input leaf_type_t i_leaf_type,

    input logic              i_surv_valid,
    input slot_vec_t         i_surv_parent,
    input logic      [L-1:0] i_surv_bit,

    input logic                          i_outcome_valid,
    input result_status_e                i_outcome_status,
    input logic           [  SLOT_W-1:0] i_outcome_slot,
    input logic           [METRIC_W-1:0] i_outcome_metric,

    output logic                          o_dec_done,
    output result_status_e                o_dec_status,
    output logic           [METRIC_W-1:0] o_dec_metric,
    output logic           [   K_MAX-1:0] o_dec_payload
);

  // history entry of one slot is {parent, bit}
  localparam int HISTORY_DEPTH = 256;
  localparam int ROW_W = $clog2(HISTORY_DEPTH);
  localparam int ENTRY_W = SLOT_W + 1;
  localparam int ENTRY_BIT = 0;
  localparam int ENTRY_PARENT_LSB = 1;
  localparam int INDEX_LOW_W = 4;
  localparam int INDEX_LOW_SIZE = 2 ** INDEX_LOW_W;
  localparam int INDEX_HIGH_SIZE = (K_MAX + INDEX_LOW_SIZE - 1) / INDEX_LOW_SIZE;

  row_ptr_t row_ptr;
  row_ptr_t row_ptr_copy;
  logic [N_LOG_MAX-1:0][L-1:0][SLOT_W-1:0] level_ptr;
  logic ptr_copy;

  logic [KC_W-1:0] index_r;
  logic [KC_W-1:0] index_nxt;

  logic [ROW_W-1:0] row_r;
  logic [ROW_W-1:0] row_nxt;
  logic read_active_r;
  logic read_active_nxt;
  logic read_last;
  logic traceback_start;

  logic ram_en;
  logic [L-1:0][ENTRY_W-1:0] history_wr_data;
  logic [L-1:0][ENTRY_W-1:0] history_rd_data;
  logic [KC_W-1:0] index_rd_data;

  logic data_valid_r;
  logic data_last_r;
  logic [SLOT_W-1:0] slot_r;
  logic [SLOT_W-1:0] slot_nxt;
  logic [ENTRY_W-1:0] entry;

  logic write_valid_r;
  logic write_last_r;
  logic [KC_W-1:0] write_index_r;
  logic write_bit_r;

  logic done_r;
  logic done_nxt;
  result_status_e status_r;
  result_status_e status_nxt;
  logic [METRIC_W-1:0] metric_r;
  logic [METRIC_W-1:0] metric_nxt;
  logic [K_MAX-1:0] payload_r;
  logic [K_MAX-1:0] payload_nxt;
  logic [INDEX_HIGH_SIZE-1:0] index_high;
  logic [INDEX_LOW_SIZE-1:0] index_low;

  // survivor copy of the row pointers
  assign ptr_copy = i_rst_n && i_surv_valid && !i_dec_start;

  always_comb begin
    row_ptr_copy = '0;
    for (int s = 0; s < L; s++) begin
      for (int p = 0; p < L; p++) begin
        if (i_surv_parent[s] == SLOT_W'(p)) begin
          row_ptr_copy[s] = row_ptr_copy[s] | row_ptr[p];
        end
      end
    end
  end

  // row pointers, one clock gate per level
  // reset, a start and a set of the level load the home pointers
  for (genvar v = 0; v < N_LOG_MAX; v++) begin : g_level
    logic level_en;
    logic level_clk;

    assign level_en = !i_rst_n || i_dec_start || i_surv_valid
        || (i_ptr_set_valid && i_ptr_set_level == N_LOG_W'(v));

    sop_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (level_en),
        .i_test_en(1'b0),
        .o_clk    (level_clk)
    );

    logic [L-1:0][SLOT_W-1:0] level_r;

    always_ff @(posedge level_clk) begin
      for (int l = 0; l < L; l++) begin
        level_r[l] <= ptr_copy ? row_ptr_copy[l][v] : SLOT_W'(l);
      end
    end

    assign level_ptr[v] = level_r;
  end

  always_comb begin
    for (int l = 0; l < L; l++) begin
      for (int v = 0; v < N_LOG_MAX; v++) begin
        row_ptr[l][v] = level_ptr[v][l];
      end
    end
  end

  // payload index of the pending row
  always_comb begin
    index_nxt = index_r;
    if (i_leaf_valid && i_leaf_type.kind == LEAF_PAYLOAD) begin
      index_nxt = i_leaf_type.index;
    end
  end

  // row counter, up while decoding and down in the traceback
  assign traceback_start = i_outcome_valid && i_outcome_status == ST_PASS;
  assign read_last = read_active_r && row_r == '0;

  always_comb begin
    row_nxt = row_r;
    read_active_nxt = read_active_r;
    if (i_dec_start) begin
      row_nxt = '0;
      read_active_nxt = 1'b0;
    end else if (i_surv_valid) begin
      row_nxt = row_r + 1'b1;
    end else if (traceback_start) begin
      row_nxt = ROW_W'(i_dec_k) - 1'b1;
      read_active_nxt = 1'b1;
    end else if (read_last) begin
      read_active_nxt = 1'b0;
    end else if (read_active_r) begin
      row_nxt = row_r - 1'b1;
    end
  end

  // history and payload index rams
  always_comb begin
    for (int s = 0; s < L; s++) begin
      history_wr_data[s] = {i_surv_parent[s], i_surv_bit[s]};
    end
  end

  assign ram_en = i_surv_valid || read_active_r;

  sop_ram_1rw #(
      .DEPTH(HISTORY_DEPTH),
      .WIDTH(L * ENTRY_W)
  ) u_history (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (ram_en),
      .i_wr     (i_surv_valid),
      .i_addr   (row_r),
      .i_wr_data(history_wr_data),
      .o_rd_data(history_rd_data)
  );

  sop_ram_1rw #(
      .DEPTH(HISTORY_DEPTH),
      .WIDTH(KC_W)
  ) u_index (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (ram_en),
      .i_wr     (i_surv_valid),
      .i_addr   (row_r),
      .i_wr_data(index_r),
      .o_rd_data(index_rd_data)
  );

  // follow the parent pointers
  assign entry = history_rd_data[slot_r];

  always_comb begin
    slot_nxt = slot_r;
    if (traceback_start) begin
      slot_nxt = i_outcome_slot;
    end else if (data_valid_r) begin
      slot_nxt = entry[ENTRY_PARENT_LSB+:SLOT_W];
    end
  end

  // payload bit select in two decoded halves of the index
  always_comb begin
    for (int h = 0; h < INDEX_HIGH_SIZE; h++) begin
      index_high[h] = write_index_r[KC_W-1:INDEX_LOW_W] == (KC_W - INDEX_LOW_W)'(h);
    end
    for (int l = 0; l < INDEX_LOW_SIZE; l++) begin
      index_low[l] = write_index_r[INDEX_LOW_W-1:0] == INDEX_LOW_W'(l);
    end
  end

  // payload and result
  always_comb begin
    payload_nxt = payload_r;
    status_nxt  = status_r;
    metric_nxt  = metric_r;
    done_nxt    = write_valid_r && write_last_r;
    if (i_outcome_valid) begin
      payload_nxt = '0;
      status_nxt  = i_outcome_status;
      metric_nxt  = traceback_start ? i_outcome_metric : '0;
      done_nxt    = !traceback_start;
    end else if (write_valid_r) begin
      for (int b = 0; b < K_MAX; b++) begin
        if (index_high[b/INDEX_LOW_SIZE] && index_low[b%INDEX_LOW_SIZE]) begin
          payload_nxt[b] = write_bit_r;
        end
      end
    end
  end

  // control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_r         <= '0;
      read_active_r <= 1'b0;
      data_valid_r  <= 1'b0;
      data_last_r   <= 1'b0;
      write_valid_r <= 1'b0;
      write_last_r  <= 1'b0;
      done_r        <= 1'b0;
    end else begin
      row_r         <= row_nxt;
      read_active_r <= read_active_nxt;
      data_valid_r  <= read_active_r;
      data_last_r   <= read_last;
      write_valid_r <= data_valid_r;
      write_last_r  <= data_last_r;
      done_r        <= done_nxt;
    end
  end

  // the result is set at every outcome
  always_ff @(posedge i_clk) begin
    status_r      <= status_nxt;
    metric_r      <= metric_nxt;
    payload_r     <= payload_nxt;
    index_r       <= index_nxt;
    slot_r        <= slot_nxt;
    write_index_r <= index_rd_data;
    write_bit_r   <= entry[ENTRY_BIT];
  end

  assign o_row_ptr     = row_ptr;
  assign o_dec_done    = done_r;
  assign o_dec_status  = status_r;
  assign o_dec_metric  = metric_r;
  assign o_dec_payload = payload_r;

`ifndef SYNTHESIS
  logic traceback_busy;
  logic done_pending_r;
  logic held_r;

  assign traceback_busy = read_active_r || data_valid_r || write_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_pending_r <= 1'b0;
      held_r <= 1'b0;
    end else begin
      if (i_dec_start) begin
        done_pending_r <= 1'b1;
      end else if (o_dec_done) begin
        done_pending_r <= 1'b0;
      end
      if (i_dec_start) begin
        held_r <= 1'b0;
      end else if (o_dec_done) begin
        held_r <= 1'b1;
      end
    end
  end

  a_ptr_set_apart_from_surv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_ptr_set_valid && i_surv_valid));
  a_ptr_set_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ptr_set_valid |-> int'(i_ptr_set_level) < N_LOG_MAX);
  a_payload_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_leaf_valid && i_leaf_type.kind == LEAF_PAYLOAD |-> i_leaf_type.index < KC_W'(i_dec_k));
  a_row_below_k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_surv_valid |-> row_r < ROW_W'(i_dec_k));
  a_all_rows_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      traceback_start |-> row_r == ROW_W'(i_dec_k));
  a_no_write_in_traceback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_surv_valid |-> !traceback_busy);
  a_no_start_in_traceback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_start |-> !traceback_busy);
  a_no_outcome_in_traceback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_outcome_valid |-> !traceback_busy);
  a_one_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dec_done |-> done_pending_r);
  a_start_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_start |-> !done_pending_r);
  a_write_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_valid_r |-> write_index_r < KC_W'(i_dec_k));
  a_status_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r |-> $stable(o_dec_status));
  a_metric_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r |-> $stable(o_dec_metric));
  a_payload_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r |-> $stable(o_dec_payload));
  a_failed_result_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec_done && o_dec_status != ST_PASS |-> o_dec_metric == '0 && o_dec_payload == '0);
`endif

endmodule
