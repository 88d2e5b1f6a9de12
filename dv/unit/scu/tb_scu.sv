module tb_scu;
  import sop_pkg::*;

  localparam int MAX_LEAVES = N_MAX;
  localparam int TIMEOUT = 6000;
  localparam int ABORT_WATCH = 200;
  localparam int TYPE_DELAY = 3;
  localparam int KIND_FROZEN = 0;
  localparam int KIND_PAYLOAD = 1;
  localparam int KIND_CRC = 2;
  localparam int VALUES_PER_ROW = 4 + 3 * L;

  logic clk;
  logic rst_n;

  logic dec_start;
  logic [BUF_W-1:0] dec_buf;
  logic [N_LOG_W-1:0] dec_n_log;
  logic abort;
  logic chan_rd_en;
  logic [BUF_W-1:0] chan_rd_buf;
  logic [CHAN_ADDR_W-1:0] chan_rd_addr;
  logic [WORD_W-1:0] chan_rd_data_lo;
  logic [WORD_W-1:0] chan_rd_data_hi;
  logic leaf_type_valid;
  leaf_type_t leaf_type_head;
  logic leaf_type_pop;
  row_ptr_t row_ptr;
  logic ptr_set_valid;
  logic [N_LOG_W-1:0] ptr_set_level;
  logic [L-1:0] live;
  logic leaf_valid;
  llr_vec_t leaf_llr;
  leaf_type_t leaf_type;
  logic surv_valid;
  logic [L-1:0] surv_bit;
  logic tree_done;

  sop_scu dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_dec_start      (dec_start),
      .i_dec_buf        (dec_buf),
      .i_dec_n_log      (dec_n_log),
      .i_abort          (abort),
      .o_chan_rd_en     (chan_rd_en),
      .o_chan_rd_buf    (chan_rd_buf),
      .o_chan_rd_addr   (chan_rd_addr),
      .i_chan_rd_data_lo(chan_rd_data_lo),
      .i_chan_rd_data_hi(chan_rd_data_hi),
      .i_leaf_type_valid(leaf_type_valid),
      .i_leaf_type      (leaf_type_head),
      .o_leaf_type_pop  (leaf_type_pop),
      .i_row_ptr        (row_ptr),
      .o_ptr_set_valid  (ptr_set_valid),
      .o_ptr_set_level  (ptr_set_level),
      .i_live           (live),
      .o_leaf_valid     (leaf_valid),
      .o_leaf_llr       (leaf_llr),
      .o_leaf_type      (leaf_type),
      .i_surv_valid     (surv_valid),
      .i_surv_bit       (surv_bit),
      .o_tree_done      (tree_done)
  );

  // case data
  int n_log;
  int size;
  int abort_leaf;
  int exp_cycles;
  int rows;
  int type_gaps;
  int chan[MAX_LEAVES];
  int kind[MAX_LEAVES];
  int index[MAX_LEAVES];
  int delay[MAX_LEAVES];
  int live_after[MAX_LEAVES];
  int parent[MAX_LEAVES][L];
  int new_bit[MAX_LEAVES][L];
  int expected[MAX_LEAVES][L];

  // run state
  int cycle;
  int start_cycle;
  int errors;
  int leaves_seen;
  int type_ptr;
  int type_wait;
  bit types_on;
  int surv_due;
  int surv_leaf;
  int crc_due;
  int crc_leaf;
  int last_leaf_cycle;
  int last_kind;
  int last_surv_cycle;
  bit done_seen;
  int done_cycles;
  bit running;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(string msg);
    if (errors < 10) begin
      $display("error at cycle %0d: %s", cycle - start_cycle, msg);
    end
    errors++;
  endtask

  // channel buffer
  always_ff @(posedge clk) begin
    if (chan_rd_en) begin
      for (int k = 0; k < LANES; k++) begin
        chan_rd_data_lo[k*LLR_W+:LLR_W] <= LLR_W'(chan[int'(chan_rd_addr)*LANES+k]);
        chan_rd_data_hi[k*LLR_W+:LLR_W] <= LLR_W'(chan[size/2+int'(chan_rd_addr)*LANES+k]);
      end
    end
  end

  // leaf types, pointer table, select and crc stand-ins
  /* verilator lint_off BLKSEQ */
  // the models keep their own bookkeeping in blocking variables and drive the dut with nonblocking ones
  always @(posedge clk) begin
    row_ptr_t ptr_next;
    cycle <= cycle + 1;
    ptr_next = row_ptr;

    if (running && leaf_type_pop) begin
      if (!leaf_type_valid) fail("pop while the leaf type is invalid");
      type_ptr = type_ptr + 1;
    end
    if (types_on && type_wait > 0) type_wait = type_wait - 1;
    leaf_type_valid <= types_on && type_wait == 0 && type_ptr < size
        && !(type_gaps != 0 && $urandom_range(
        2
    ) == 0);
    leaf_type_head.kind <= leaf_kind_e'(kind[type_ptr%MAX_LEAVES]);
    leaf_type_head.index <= KC_W'(index[type_ptr%MAX_LEAVES]);

    if (ptr_set_valid) begin
      if (surv_valid) fail("pointer set with a survivor update");
      for (int l = 0; l < L; l++) ptr_next[l][ptr_set_level] = SLOT_W'(l);
    end
    if (surv_valid) begin
      for (int l = 0; l < L; l++) ptr_next[l] = row_ptr[parent[surv_leaf%MAX_LEAVES][l]];
      live <= L'(live_after[surv_leaf%MAX_LEAVES]);
      last_surv_cycle = cycle;
    end
    row_ptr <= ptr_next;

    if (running && chan_rd_en && chan_rd_buf != dec_buf) fail("read from the wrong buffer");

    surv_valid <= 1'b0;
    if (surv_due >= 0 && cycle + 1 == surv_due) begin
      surv_valid <= 1'b1;
      for (int l = 0; l < L; l++) surv_bit[l] <= new_bit[surv_leaf%MAX_LEAVES][l] != 0;
      surv_due <= -1;
    end

    abort <= 1'b0;
    if (crc_due >= 0 && cycle == crc_due) begin
      live <= L'(live_after[crc_leaf%MAX_LEAVES]);
      crc_due <= -1;
    end

    if (running && leaf_valid) begin
      int leaf;
      leaf = leaves_seen;
      if (leaf >= rows) begin
        fail($sformatf("leaf event %0d beyond the expected %0d", leaf, rows));
      end else begin
        for (int l = 0; l < L; l++) begin
          if (int'(signed'(leaf_llr[l])) != expected[leaf][l]) begin
            fail($sformatf(
                 "leaf %0d slot %0d llr %0d expected %0d",
                 leaf,
                 l,
                 int'(signed'(leaf_llr[l])),
                 expected[leaf][l]
                 ));
          end
        end
        if (int'(leaf_type.kind) != kind[leaf] || int'(leaf_type.index) != index[leaf]) begin
          fail($sformatf("leaf %0d type mismatch", leaf));
        end
        if (leaf > 0) begin
          if (last_kind == KIND_FROZEN && cycle < last_leaf_cycle + 1) fail("frozen spacing");
          if (last_kind == KIND_CRC && cycle < last_leaf_cycle + 2) fail("crc spacing");
          if (last_kind == KIND_PAYLOAD && cycle < last_surv_cycle + 2) fail("payload spacing");
        end
        if (kind[leaf] == KIND_PAYLOAD) begin
          surv_due  <= cycle + delay[leaf];
          surv_leaf <= leaf;
          if (delay[leaf] == 1) begin
            surv_valid <= 1'b1;
            for (int l = 0; l < L; l++) surv_bit[l] <= new_bit[leaf][l] != 0;
            surv_due <= -1;
          end
        end
        if (kind[leaf] == KIND_CRC) begin
          crc_due  <= cycle + 1;
          crc_leaf <= leaf;
          if (leaf == abort_leaf) abort <= 1'b1;
        end
        last_kind = kind[leaf];
        last_leaf_cycle = cycle;
      end
      leaves_seen = leaves_seen + 1;
    end

    if (running && tree_done) begin
      if (done_seen) fail("second tree_done");
      done_seen   = 1'b1;
      done_cycles = cycle - start_cycle;
      if (leaves_seen != size) fail($sformatf("tree_done after %0d leaves", leaves_seen));
      if (last_kind != KIND_PAYLOAD && cycle < last_leaf_cycle + 2) fail("tree_done spacing");
      if (last_kind == KIND_PAYLOAD && cycle < last_surv_cycle + 1) fail("tree_done spacing");
      if (exp_cycles >= 0 && cycle - start_cycle != exp_cycles) begin
        fail($sformatf(
             "schedule took %0d cycles, formula gives %0d", cycle - start_cycle, exp_cycles));
      end
    end
  end

  task automatic load_case(string path);
    int fd;
    int code;
    int count;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    count = $fscanf(fd, "%d %d %d %d %d", n_log, abort_leaf, exp_cycles, rows, type_gaps);
    size  = 1 << n_log;
    for (int p = 0; p < size; p++) count += $fscanf(fd, "%d", chan[p]);
    for (int leaf = 0; leaf < rows; leaf++) begin
      code = $fscanf(fd, "%d %d %d %d", kind[leaf], index[leaf], delay[leaf], live_after[leaf]);
      for (int l = 0; l < L; l++) code += $fscanf(fd, "%d", parent[leaf][l]);
      for (int l = 0; l < L; l++) code += $fscanf(fd, "%d", new_bit[leaf][l]);
      for (int l = 0; l < L; l++) code += $fscanf(fd, "%d", expected[leaf][l]);
      if (code != VALUES_PER_ROW) $fatal(1, "%s: short row for leaf %0d", path, leaf);
    end
    if (count != 5 + size) $fatal(1, "%s: short header or channel", path);
    for (int leaf = rows; leaf < size; leaf++) begin
      kind[leaf]  = KIND_FROZEN;
      index[leaf] = 0;
    end
    $fclose(fd);
  endtask

  task automatic run_case(string name, output bit passed);
    int limit;
    errors = 0;
    leaves_seen = 0;
    done_seen = 1'b0;
    last_kind = KIND_FROZEN;
    @(negedge clk);
    dec_start = 1'b1;
    dec_n_log = N_LOG_W'(n_log);
    dec_buf   = BUF_W'(n_log % 2);
    @(posedge clk);
    start_cycle = cycle;
    running = 1'b1;
    types_on = 1'b1;
    type_ptr = 0;
    type_wait = TYPE_DELAY;
    surv_due = -1;
    crc_due = -1;
    for (int l = 0; l < L; l++) begin
      for (int v = 0; v < N_LOG_MAX; v++) row_ptr[l][v] = SLOT_W'(l);
    end
    live = L'(1);
    @(negedge clk);
    dec_start = 1'b0;
    limit = (abort_leaf >= 0) ? TIMEOUT / 2 : TIMEOUT;
    for (int c = 0; c < limit && !done_seen; c++) @(negedge clk);
    if (abort_leaf >= 0) begin
      if (done_seen) fail("tree_done after abort");
      if (leaves_seen != abort_leaf + 1) begin
        fail($sformatf("%0d leaf events, abort came after leaf %0d", leaves_seen, abort_leaf));
      end
    end else if (!done_seen) begin
      fail("no tree_done");
    end
    repeat (ABORT_WATCH) @(negedge clk);
    running  = 1'b0;
    types_on = 1'b0;
    passed   = (errors == 0);
    $display("%s %s: %0d leaves, %0d cycles", passed ? "PASS" : "FAIL", name, leaves_seen,
             done_seen ? done_cycles : -1);
  endtask

  // a decode cut by reset leaves no event behind, and the next case starts clean
  task automatic reset_in_decode(output bit passed);
    errors = 0;
    @(negedge clk);
    dec_start = 1'b1;
    dec_n_log = N_LOG_W'(n_log);
    dec_buf   = BUF_W'(n_log % 2);
    @(posedge clk);
    start_cycle = cycle;
    types_on = 1'b1;
    type_ptr = 0;
    type_wait = TYPE_DELAY;
    surv_due = -1;
    crc_due = -1;
    @(negedge clk);
    dec_start = 1'b0;
    repeat (size) @(negedge clk);
    rst_n = 1'b0;
    types_on = 1'b0;
    surv_due = -1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (ABORT_WATCH) begin
      @(negedge clk);
      if (leaf_valid || tree_done || chan_rd_en || leaf_type_pop || ptr_set_valid) begin
        fail("activity after reset");
      end
    end
    passed = (errors == 0);
    $display("%s reset during a decode", passed ? "PASS" : "FAIL");
  endtask

  initial begin
    string vec_dir;
    string name;
    int list;
    int passed_count;
    int failed_count;
    bit passed;
    if (!$value$plusargs("VEC_DIR=%s", vec_dir)) vec_dir = ".";
    rst_n = 1'b0;
    dec_start = 1'b0;
    dec_buf = '0;
    dec_n_log = N_LOG_W'(N_LOG_MIN);
    abort = 1'b0;
    surv_valid = 1'b0;
    surv_bit = '0;
    live = '0;
    leaf_type_valid = 1'b0;
    running = 1'b0;
    types_on = 1'b0;
    cycle = 0;
    surv_due = -1;
    crc_due = -1;
    passed_count = 0;
    failed_count = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    list = $fopen({vec_dir, "/cases.txt"}, "r");
    if (list == 0) $fatal(1, "no case list in %s", vec_dir);
    while ($fscanf(
        list, "%s", name
    ) == 1) begin
      load_case({vec_dir, "/", name});
      if (passed_count + failed_count == 1) begin
        reset_in_decode(passed);
        if (passed) passed_count++;
        else failed_count++;
      end
      run_case(name, passed);
      if (passed) passed_count++;
      else failed_count++;
    end
    $fclose(list);
    $display("%0d passed, %0d failed", passed_count, failed_count);
    if (failed_count != 0 || passed_count == 0) $fatal(1, "sop_scu unit test failed");
    $finish;
  end

endmodule
