module sop_ldpc_ratercv_transpose
  import sop_ldpc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                 i_start,
    input logic [     QM_W-1:0] i_qm,
    input logic [ROW_LEN_W-1:0] i_row_len,

    // soft-bit beats in packet order
    input  logic                  i_beat_valid,
    output logic                  o_beat_ready,
    input  logic [7:0][LLR_W-1:0] i_beat,
    input  logic                  i_beat_final,

    // row runs, block by block and row by row within a block
    output logic                             o_run_valid,
    input  logic                             i_run_take,
    input  logic                             i_run_release,
    output logic [           2:0]            o_run_row,
    output logic [           5:0]            o_run_len,
    output logic                             o_run_last,
    output logic [HARQ_LANES-1:0][LLR_W-1:0] o_run_data
);

  // a group is 8 symbols of every row, that is QM beats
  localparam int GROUP_SYMBOLS = 8;
  localparam int BEAT_LANES = 8;
  localparam int STAGE_VALUES = QM_MAX * BEAT_LANES;
  localparam int WORD_W = GROUP_SYMBOLS * LLR_W;
  localparam int RAM_DEPTH = 2 * QM_MAX * 4;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int BLOCK_W = ROW_LEN_W - 5;

  typedef enum logic [1:0] {
    RUN_FREE  = 2'd0,
    RUN_READY = 2'd1,
    RUN_USED  = 2'd2
  } run_state_e;

  // the macro takes one row of 8 values a cycle while a beat carries up to 8 rows, so a group of
  // QM beats is staged as it arrives and held while its rows are written, one row a cycle
  logic       [              2:0]                            stage_count_r;
  logic                                                      stage_full_r;
  logic                                                      stage_final_r;
  logic       [       QM_MAX-1:0][BEAT_LANES-1:0][LLR_W-1:0] stage_r;
  logic       [              2:0]                            stage_slot;
  logic                                                      beat_take;
  logic                                                      group_complete;
  logic                                                      stage_move;

  // group being written into the transposition buffer, one row a cycle
  logic                                                      hold_valid_r;
  logic                                                      hold_final_r;
  logic       [              2:0]                            hold_row_r;
  logic       [      BLOCK_W+1:0]                            hold_group_r;
  logic                                                      hold_clk;
  logic       [ STAGE_VALUES-1:0][     LLR_W-1:0]            hold_r;
  logic       [GROUP_SYMBOLS-1:0][     LLR_W-1:0]            gathered;
  logic                                                      hold_parity;
  logic                                                      hold_write;
  logic                                                      hold_row_last;
  logic                                                      hold_done;

  // blocks in the buffer, one per parity
  logic       [              1:0]                            block_full_r;

  // reads of the blocks into the run buffers
  logic                                                      read_active_r;
  logic       [      BLOCK_W-1:0]                            read_block_r;
  logic       [              2:0]                            read_row_r;
  logic       [              1:0]                            read_q_r;
  logic                                                      fill_r;
  logic       [    ROW_LEN_W-1:0]                            row_len_less;
  logic       [      BLOCK_W-1:0]                            last_block;
  logic                                                      read_last_block;
  logic       [              1:0]                            read_q_last;
  logic                                                      read_row_last;
  logic                                                      read_go;
  logic                                                      read_run_done;
  logic       [              5:0]                            read_len;

  logic                                                      land_valid_r;
  logic                                                      land_buffer_r;
  logic       [              1:0]                            land_q_r;
  logic                                                      land_done_r;
  logic       [              2:0]                            land_row_r;
  logic       [              5:0]                            land_len_r;
  logic                                                      land_last_r;

  // run buffers
  run_state_e [              1:0]                            run_state_r;
  logic       [              1:0][           2:0]            run_row_r;
  logic       [              1:0][           5:0]            run_len_r;
  logic       [              1:0]                            run_last_r;
  logic       [              1:0][HARQ_LANES-1:0][LLR_W-1:0] run_r;
  logic                                                      head_r;
  logic                                                      used_r;

  logic                                                      ram_wr_en;
  logic       [   RAM_ADDR_W-1:0]                            ram_wr_addr;
  logic       [       WORD_W-1:0]                            ram_wr_data;
  logic                                                      ram_rd_en;
  logic       [   RAM_ADDR_W-1:0]                            ram_rd_addr;
  logic       [       WORD_W-1:0]                            ram_rd_data;

  // staging
  assign stage_move = stage_full_r && (!hold_valid_r || hold_done);
  assign o_beat_ready = !stage_full_r || stage_move;
  assign beat_take = i_beat_valid && o_beat_ready;
  assign stage_slot = stage_full_r ? 3'd0 : stage_count_r;
  assign group_complete = beat_take && ({1'b0, stage_slot} == i_qm - 1'b1 || i_beat_final);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      stage_count_r <= '0;
      stage_full_r  <= 1'b0;
      stage_final_r <= 1'b0;
    end else begin
      if (beat_take) begin
        stage_count_r <= group_complete ? 3'd0 : stage_slot + 1'b1;
      end else if (stage_move) begin
        stage_count_r <= '0;
      end
      if (group_complete) begin
        stage_full_r  <= 1'b1;
        stage_final_r <= i_beat_final;
      end else if (stage_move) begin
        stage_full_r <= 1'b0;
      end
    end
  end

  // every staging slot, the hold copy and every quarter of a run buffer has its own clock gate
  // because an enable costs a multiplexer a bit
  for (genvar slot = 0; slot < QM_MAX; slot++) begin : g_stage
    logic slot_clk;

    sop_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (beat_take && stage_slot == 3'(slot)),
        .i_test_en(1'b0),
        .o_clk    (slot_clk)
    );

    logic [BEAT_LANES-1:0][LLR_W-1:0] slot_r;

    always_ff @(posedge slot_clk) begin
      slot_r <= i_beat;
    end

    assign stage_r[slot] = slot_r;
  end

  // hold and write rows
  assign hold_parity = hold_group_r[2];
  assign hold_write = hold_valid_r && !block_full_r[hold_parity];
  assign hold_row_last = {1'b0, hold_row_r} == i_qm - 1'b1;
  assign hold_done = hold_write && hold_row_last;

  // value s of row r sits at offset s*QM + r of the group. the hold copy moves down one value
  // a row, so row r is always taken from offsets s*QM
  for (genvar symbol = 0; symbol < GROUP_SYMBOLS; symbol++) begin : g_gather
    always_comb begin
      case (i_qm)
        QM_W'(2): gathered[symbol] = hold_r[2*symbol];
        QM_W'(4): gathered[symbol] = hold_r[4*symbol];
        QM_W'(6): gathered[symbol] = hold_r[6*symbol];
        default:  gathered[symbol] = hold_r[8*symbol];
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      hold_valid_r <= 1'b0;
      hold_final_r <= 1'b0;
      hold_row_r   <= '0;
      hold_group_r <= '0;
    end else begin
      if (hold_write) begin
        hold_row_r <= hold_row_last ? 3'd0 : hold_row_r + 1'b1;
      end
      if (hold_done) begin
        hold_group_r <= hold_group_r + 1'b1;
      end
      if (stage_move) begin
        hold_valid_r <= 1'b1;
        hold_final_r <= stage_final_r;
      end else if (hold_done) begin
        hold_valid_r <= 1'b0;
      end
    end
  end

  sop_clock_gate u_hold_gate (
      .i_clk    (i_clk),
      .i_en     (stage_move || hold_write),
      .i_test_en(1'b0),
      .o_clk    (hold_clk)
  );

  always_ff @(posedge hold_clk) begin
    if (stage_move) begin
      hold_r <= stage_r;
    end else begin
      hold_r <= {LLR_W'(0), hold_r[STAGE_VALUES-1:1]};
    end
  end

  // a block is readable once its last group is written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      block_full_r <= '0;
    end else begin
      for (int parity = 0; parity < 2; parity++) begin
        if (hold_done && hold_parity == 1'(parity) && (hold_group_r[1:0] == 2'd3 || hold_final_r)) begin
          block_full_r[parity] <= 1'b1;
        end else if (read_go && read_run_done && read_row_last && read_block_r[0] == 1'(parity)) begin
          block_full_r[parity] <= 1'b0;
        end
      end
    end
  end

  assign ram_wr_en = hold_write;
  assign ram_wr_addr = {hold_parity, hold_row_r, hold_group_r[1:0]};
  assign ram_wr_data = gathered;

  // reads, four a run for a whole block
  assign row_len_less = i_row_len - 1'b1;
  assign last_block = row_len_less[ROW_LEN_W-1:5];
  assign read_last_block = read_block_r == last_block;
  assign read_q_last = read_last_block ? row_len_less[4:3] : 2'd3;
  assign read_len = read_last_block ? {1'b0, row_len_less[4:0]} + 1'b1 : 6'd32;
  assign read_row_last = {1'b0, read_row_r} == i_qm - 1'b1;
  assign read_run_done = read_q_r == read_q_last;
  // a buffer released this cycle can take reads, their data lands after the release
  assign read_go = read_active_r && block_full_r[read_block_r[0]] &&
      (run_state_r[fill_r] == RUN_FREE || (i_run_release && used_r == fill_r));

  assign ram_rd_en = read_go;
  assign ram_rd_addr = {read_block_r[0], read_row_r, read_q_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_active_r <= 1'b0;
      read_block_r  <= '0;
      read_row_r    <= '0;
      read_q_r      <= '0;
      fill_r        <= 1'b0;
    end else if (i_start) begin
      read_active_r <= 1'b1;
      read_block_r  <= '0;
      read_row_r    <= '0;
      read_q_r      <= '0;
      fill_r        <= 1'b0;
    end else if (read_go) begin
      read_q_r <= read_run_done ? 2'd0 : read_q_r + 1'b1;
      if (read_run_done) begin
        fill_r     <= !fill_r;
        read_row_r <= read_row_last ? 3'd0 : read_row_r + 1'b1;
        if (read_row_last) begin
          read_block_r <= read_block_r + 1'b1;
          if (read_last_block) begin
            read_active_r <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      land_valid_r <= 1'b0;
    end else begin
      land_valid_r <= read_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_go) begin
      land_buffer_r <= fill_r;
      land_q_r      <= read_q_r;
      land_done_r   <= read_run_done;
      land_row_r    <= read_row_r;
      land_len_r    <= read_len;
      land_last_r   <= read_last_block && read_row_last;
    end
  end

  // run buffers, one filling while the other is cut into requests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      run_state_r <= {RUN_FREE, RUN_FREE};
      head_r      <= 1'b0;
      used_r      <= 1'b0;
    end else begin
      for (int index = 0; index < 2; index++) begin
        if (land_valid_r && land_done_r && land_buffer_r == 1'(index)) begin
          run_state_r[index] <= RUN_READY;
        end else if (i_run_take && head_r == 1'(index)) begin
          run_state_r[index] <= RUN_USED;
        end else if (i_run_release && used_r == 1'(index)) begin
          run_state_r[index] <= RUN_FREE;
        end
      end
      if (i_run_take) begin
        head_r <= !head_r;
      end
      if (i_run_release) begin
        used_r <= !used_r;
      end
    end
  end

  for (genvar index = 0; index < 2; index++) begin : g_run
    for (genvar quarter = 0; quarter < 4; quarter++) begin : g_quarter
      logic quarter_clk;

      sop_clock_gate u_gate (
          .i_clk    (i_clk),
          .i_en     (land_valid_r && land_buffer_r == 1'(index) && land_q_r == 2'(quarter)),
          .i_test_en(1'b0),
          .o_clk    (quarter_clk)
      );

      logic [WORD_W-1:0] quarter_r;

      always_ff @(posedge quarter_clk) begin
        quarter_r <= ram_rd_data;
      end

      assign run_r[index][8*quarter+:8] = quarter_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (land_valid_r && land_done_r) begin
      run_row_r[land_buffer_r]  <= land_row_r;
      run_len_r[land_buffer_r]  <= land_len_r;
      run_last_r[land_buffer_r] <= land_last_r;
    end
  end

  assign o_run_valid = run_state_r[head_r] == RUN_READY;
  assign o_run_row   = run_row_r[head_r];
  assign o_run_len   = run_len_r[head_r];
  assign o_run_last  = run_last_r[head_r];
  assign o_run_data  = ({HARQ_WORD_W{!used_r}} & run_r[0]) | ({HARQ_WORD_W{used_r}} & run_r[1]);

  sop_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(ram_wr_data),
      .i_wr_mask({WORD_W{1'b1}}),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(ram_rd_data)
  );

`ifndef SYNTHESIS
  a_write_free_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_wr_en |-> !block_full_r[hold_parity]);
  a_read_full_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_rd_en |-> block_full_r[read_block_r[0]]);
  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run_take |-> o_run_valid);
  a_release_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run_release |-> run_state_r[used_r] == RUN_USED);
  a_land_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    land_valid_r |-> run_state_r[land_buffer_r] == RUN_FREE);
  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_beat_valid && !o_beat_ready |=> i_beat_valid && $stable(
      i_beat
  ) && $stable(
      i_beat_final
  ));
  a_idle_after_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> !o_run_valid);
`endif

endmodule
