module tb_output;
  import sop_ldpc_pkg::*;

  localparam int WORD_W = 64;
  localparam int BLOCKS_MAX = 256;
  localparam int COLUMNS_MAX = INFO_COLS_MAX;
  localparam int WATCHDOG = 400000;
  localparam int HOLD_CYCLES = 3000;
  localparam int TIMED_SLACK = 8;
  localparam int QUEUE_BEATS = 2;
  localparam int RESET_BLOCKS = 2;

  typedef struct {
    int z;
    int kp;
    int crc;
    int length;
    int iterations;
    int stop_met;
    int columns;
    int status;
    int timed;
    int words;
  } block_t;

  logic                  clk;
  logic                  rst_n;
  logic                  cfg_valid;
  out_cfg_t              cfg;
  logic                  hd_valid;
  logic                  hd_ready;
  logic     [ LANES-1:0] hd;
  logic                  hd_last;
  logic     [ITER_W-1:0] iterations;
  logic                  stop_met;
  logic                  res_valid;
  logic                  res_ready;
  logic     [WORD_W-1:0] res_data;
  logic                  res_last;

  sop_ldpc_output dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cfg_valid (cfg_valid),
      .i_cfg       (cfg),
      .i_hd_valid  (hd_valid),
      .o_hd_ready  (hd_ready),
      .i_hd        (hd),
      .i_hd_last   (hd_last),
      .i_iterations(iterations),
      .i_stop_met  (stop_met),
      .o_res_valid (res_valid),
      .i_res_ready (res_ready),
      .o_res_data  (res_data),
      .o_res_last  (res_last)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  block_t              blocks            [BLOCKS_MAX];
  logic   [ LANES-1:0] columns           [BLOCKS_MAX] [COLUMNS_MAX];
  logic   [WORD_W-1:0] payload           [BLOCKS_MAX] [  OUT_WORDS];
  int                  block_count;
  int                  cycle;

  // sink state
  int                  ready_percent;
  bit                  sink_hold;
  int                  sink_block;
  int                  sink_beat;
  int                  block_errors      [BLOCKS_MAX];
  int                  header_cycle      [BLOCKS_MAX];
  int                  done_blocks;
  bit                  beat_held;
  logic   [  WORD_W:0] held_beat;

  // driver state
  int                  first_offer_cycle [BLOCKS_MAX];
  int                  first_column_cycle[BLOCKS_MAX];
  int                  overlap_columns;
  int                  sent;
  int                  holds;
  bit                  in_packet;

  task automatic read_vectors(input string path);
    int fd;
    int words;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("error: cannot open %s", path);
      $display("0 passed, 1 failed");
      $finish;
    end
    void'($fscanf(fd, "%d", block_count));
    for (int n = 0; n < block_count; n++) begin
      void'($fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d",
          blocks[n].z,
          blocks[n].kp,
          blocks[n].crc,
          blocks[n].length,
          blocks[n].iterations,
          blocks[n].stop_met,
          blocks[n].columns,
          blocks[n].status,
          blocks[n].timed
      ));
      for (int c = 0; c < blocks[n].columns; c++) begin
        void'($fscanf(fd, "%h", columns[n][c]));
      end
      void'($fscanf(fd, "%d", words));
      blocks[n].words = words;
      for (int w = 0; w < words; w++) begin
        void'($fscanf(fd, "%h", payload[n][w]));
      end
    end
    $fclose(fd);
  endtask

  // block numbers index arrays of BLOCKS_MAX entries
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WORD_W-1:0] header_of(input int n);
    logic [WORD_W-1:0] value;
    value = '0;
    value[HDR_STATUS_LSB+:3] = 3'(blocks[n].status);
    value[HDR_ITER_LSB+:ITER_W] = ITER_W'(blocks[n].iterations);
    value[HDR_LENGTH_LSB+:KP_W] = KP_W'(blocks[n].length);
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // sink, checks every beat against the next block's expected packet
  initial begin
    forever begin
      @(posedge clk);
      sink_cycle();
    end
  end

  task automatic sink_cycle();
    cycle <= cycle + 1;
    if (!rst_n) begin
      beat_held = 1'b0;
    end else begin
      if (beat_held && !(res_valid && {res_last, res_data} == held_beat)) begin
        $display("error: result beat changed or dropped while not taken at cycle %0d", cycle);
        block_errors[sink_block]++;
      end
      beat_held = res_valid && !res_ready;
      held_beat = {res_last, res_data};
      if (res_valid && sink_beat == 0 && header_cycle[sink_block] < 0) begin
        header_cycle[sink_block] = cycle;
      end
      if (res_valid && res_ready) begin
        check_beat();
      end
      res_ready <= !sink_hold && ($urandom_range(99) < ready_percent);
    end
  endtask

  task automatic check_beat();
    logic [WORD_W-1:0] expected;
    bit                last;
    if (sink_block >= block_count) begin
      $display("error: beat after the last block at cycle %0d", cycle);
      block_errors[BLOCKS_MAX-1]++;
      return;
    end
    expected = (sink_beat == 0) ? header_of(sink_block) : payload[sink_block][sink_beat-1];
    last = (sink_beat == blocks[sink_block].words);
    if (res_data != expected || res_last != last) begin
      if (block_errors[sink_block] < 4) begin
        $display("error: block %0d beat %0d: %h last %0b, expected %h last %0b", sink_block,
                 sink_beat, res_data, res_last, expected, last);
      end
      block_errors[sink_block]++;
    end
    in_packet = !res_last;
    if (res_last) begin
      sink_block++;
      sink_beat = 0;
      done_blocks++;
    end else begin
      sink_beat++;
    end
  endtask

  // driver, one block at a time as the decoder hands them over
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic send_block(input int n, input bit gaps);
    cfg.z = Z_W'(blocks[n].z);
    cfg.kp = KP_W'(blocks[n].kp);
    cfg.crc = crc_e'(blocks[n].crc);
    cfg.length = KP_W'(blocks[n].length);
    cfg_valid <= 1'b1;
    @(posedge clk);
    cfg_valid <= 1'b0;
    cfg <= '0;
    repeat (gaps ? $urandom_range(40) : 2) @(posedge clk);

    iterations <= ITER_W'(blocks[n].iterations);
    stop_met   <= blocks[n].stop_met[0];
    for (int c = 0; c < blocks[n].columns; c++) begin
      while (gaps && $urandom_range(
          3
      ) == 0) begin
        hd_valid <= 1'b0;
        @(posedge clk);
      end
      hd_valid <= 1'b1;
      hd <= columns[n][c];
      hd_last <= (c == blocks[n].columns - 1);
      @(posedge clk);
      if (c == 0) begin
        first_offer_cycle[n] = cycle;
      end
      while (!hd_ready) begin
        @(posedge clk);
      end
      if (c == 0) begin
        first_column_cycle[n] = cycle;
      end
      if (in_packet || res_valid) begin
        overlap_columns++;
      end
    end
    hd_valid <= 1'b0;
    hd <= 'x;
    hd_last <= 1'b0;
    iterations <= 'x;
    stop_met <= 1'bx;
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic wait_idle();
    int guard = 0;
    while ((done_blocks != sent || res_valid) && guard < WATCHDOG) begin
      @(posedge clk);
      guard++;
    end
  endtask

  initial begin
    string path;
    int passed;
    int failed;
    int hold_start;
    int hold_end;
    int victim;
    int bound;
    int n;
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("error: no +vectors file");
      $display("0 passed, 1 failed");
      $finish;
    end
    read_vectors(path);
    foreach (block_errors[b]) block_errors[b] = 0;
    foreach (header_cycle[b]) header_cycle[b] = -1;

    rst_n = 1'b0;
    cfg_valid = 1'b0;
    cfg = '0;
    hd_valid = 1'b0;
    hd = '0;
    hd_last = 1'b0;
    iterations = '0;
    stop_met = 1'b0;
    res_ready = 1'b0;
    cycle = 0;
    sink_block = 0;
    sink_beat = 0;
    sink_hold = 1'b0;
    ready_percent = 100;
    sent = 0;
    holds = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    n = 0;
    while (n < block_count - RESET_BLOCKS) begin
      if (blocks[n].timed != 0) begin
        // timed blocks start on an idle unit and see an idle result port
        wait_idle();
        ready_percent = 100;
        send_block(n, 1'b0);
        sent++;
        n++;
      end else if (n % 9 == 4 && n + 2 < block_count - RESET_BLOCKS &&
                   blocks[n].words >= QUEUE_BEATS &&
                   blocks[n+1].timed == 0 && blocks[n+2].timed == 0) begin
        // hold the result port, so both buffers fill and the third block waits. The first
        // block has more beats than the result queue holds, so its buffer stays busy.
        wait_idle();
        sink_hold  = 1'b1;
        hold_start = cycle;
        send_block(n, 1'b1);
        send_block(n + 1, 1'b1);
        fork
          send_block(n + 2, 1'b1);
          begin
            while (cycle < hold_start + HOLD_CYCLES) @(posedge clk);
            hold_end  = cycle;
            sink_hold = 1'b0;
          end
        join
        if (first_column_cycle[n+1] > hold_end || first_column_cycle[n+2] <= hold_end) begin
          $display("error: blocks %0d to %0d were not held by the full buffers", n, n + 2);
          block_errors[n+2]++;
        end
        holds++;
        sent += 3;
        n += 3;
      end else begin
        ready_percent = 20 + 40 * $urandom_range(2);
        send_block(n, 1'b1);
        sent++;
        n++;
      end
    end
    wait_idle();

    // reset while a result drains, then a block that starts in the first cycle after reset
    victim = block_count - RESET_BLOCKS;
    sink_hold = 1'b1;
    send_block(victim, 1'b1);
    while (!res_valid) @(posedge clk);
    ready_percent = 50;
    sink_hold = 1'b0;
    repeat (4 + $urandom_range(8)) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    repeat (3) begin
      @(posedge clk);
      if (res_valid || hd_ready) begin
        $display("error: a port is active in reset at cycle %0d", cycle);
        block_errors[victim]++;
      end
    end
    if (sink_block != victim || sink_beat == 0) begin
      $display("error: the reset did not meet a result in mid-transfer");
      block_errors[victim]++;
    end
    sink_block = victim + 1;
    sink_beat = 0;
    in_packet = 1'b0;
    done_blocks = victim + 1;
    sent = victim + 1;
    rst_n <= 1'b1;
    send_block(victim + 1, 1'b0);
    sent++;
    wait_idle();

    // a few idle cycles in which nothing more may come out
    repeat (20) @(posedge clk);

    passed = 0;
    failed = 0;
    for (n = 0; n < block_count; n++) begin
      if (n >= done_blocks) begin
        $display("error: block %0d gave no result", n);
        block_errors[n]++;
      end
      if (blocks[n].timed != 0 && header_cycle[n] >= 0) begin
        bound = (blocks[n].kp + WORD_W - 1) / WORD_W + blocks[n].columns + TIMED_SLACK;
        $display("block %0d: z=%0d kp=%0d, header %0d cycles after the first column (bound %0d)",
                 n, blocks[n].z, blocks[n].kp, header_cycle[n] - first_offer_cycle[n], bound);
        if (header_cycle[n] - first_offer_cycle[n] > bound) begin
          $display("error: block %0d header late", n);
          block_errors[n]++;
        end
      end
      if (block_errors[n] == 0) begin
        passed++;
      end else begin
        $display("fail: block %0d z=%0d kp=%0d crc=%0d, %0d errors", n, blocks[n].z, blocks[n].kp,
                 blocks[n].crc, block_errors[n]);
        failed++;
      end
    end
    if (block_errors[BLOCKS_MAX-1] != 0 || block_count == 0) begin
      failed++;
    end
    if (holds == 0) begin
      $display("error: the result port was never held with both buffers full");
      failed++;
    end
    if (overlap_columns == 0) begin
      $display("error: no block filled while another drained");
      failed++;
    end
    $display("%0d columns taken while a result drained, %0d holds with both buffers full",
             overlap_columns, holds);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #(10 * WATCHDOG);
    $display("error: watchdog at cycle %0d", cycle);
    $display("0 passed, 1 failed");
    $finish;
  end

endmodule
