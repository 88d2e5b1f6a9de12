module tb_combine;
  import sop_ldpc_pkg::*;

  localparam int HARQ_WORDS = HARQ_WORDS_DEFAULT;
  localparam int STEP_INIT = 1;
  localparam int STEP_CB = 2;
  localparam int STEP_LOAD = 3;
  localparam int STREAM_MAX = E_MAX + 8 * 64;
  localparam int LOAD_GROUPS_MAX = COLS * GROUPS;
  localparam int RESET_CYCLES = 4;
  localparam int LOAD_LATENCY = 8;

  logic                          clk;
  logic                          rst_n;
  int                            cycle;

  logic                          llr_tvalid;
  logic                          llr_tready;
  logic      [             63:0] llr_tdata;
  logic                          llr_tlast;
  logic                          job_valid;
  logic                          job_ready;
  rcv_job_t                      job;
  logic                          rcv_done;
  logic                          rcv_length_error;
  logic                          rcv_req_valid;
  logic                          rcv_req_ready;
  harq_req_t                     rcv_req;
  logic                          harq_req_valid;
  logic                          harq_req_ready;
  harq_req_t                     harq_req;
  logic                          comb_start;
  logic                          comb_new;
  logic      [     REGION_W-1:0] comb_base;
  logic      [REGION_WORD_W-1:0] comb_words;
  logic                          comb_done;
  logic                          load_start;
  load_cfg_t                     load_cfg;
  logic                          load_done;
  logic                          app_valid;
  app_load_t                     app;

  sop_ldpc_ratercv u_ratercv (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_llr_tvalid  (llr_tvalid),
      .o_llr_tready  (llr_tready),
      .i_llr_tdata   (llr_tdata),
      .i_llr_tlast   (llr_tlast),
      .i_job_valid   (job_valid),
      .o_job_ready   (job_ready),
      .i_job         (job),
      .o_done        (rcv_done),
      .o_length_error(rcv_length_error),
      .o_req_valid   (rcv_req_valid),
      .i_req_ready   (rcv_req_ready),
      .o_req         (rcv_req)
  );

  sop_ldpc_harq #(
      .HARQ_WORDS(HARQ_WORDS)
  ) u_harq (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_comb_start(comb_start),
      .i_comb_new  (comb_new),
      .i_comb_base (comb_base),
      .i_comb_words(comb_words),
      .i_req_valid (harq_req_valid),
      .o_req_ready (harq_req_ready),
      .i_req       (harq_req),
      .o_comb_done (comb_done),
      .i_load_start(load_start),
      .i_load_cfg  (load_cfg),
      .o_load_done (load_done),
      .o_app_valid (app_valid),
      .o_app       (app)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // request slice, random ready toward the rate recovery and held valid toward the HARQ unit
  int   ready_percent;
  logic allow;

  always @(negedge clk) begin
    allow <= $urandom_range(99) < ready_percent;
  end

  assign rcv_req_ready = allow && (!harq_req_valid || harq_req_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      harq_req_valid <= 1'b0;
    end else if (rcv_req_ready) begin
      harq_req_valid <= rcv_req_valid;
      harq_req       <= rcv_req;
    end else if (harq_req_ready) begin
      harq_req_valid <= 1'b0;
    end
  end

  bit verbose;
  int errors;
  int passed;
  int failed;

  // monitors, written here only
  int rcv_done_count;
  bit rcv_error_seen;
  int comb_done_count;
  int comb_done_cycle;
  int load_done_count;
  int app_count;
  int monitor_errors;
  int beats_in_job;
  int first_beat_cycle;
  int last_beat_cycle;
  int job_cycle;
  int overlap_cycles;

  // load expectations, written by the load step
  int load_region_first;
  int load_region_end;
  int load_expect[LOAD_GROUPS_MAX][HARQ_LANES];
  int load_groups;
  int load_words;
  int load_first_app;

  // cleared once at the start, a reset in mid-test keeps the counts
  logic monitor_clear;

  always @(posedge clk) begin
    if (monitor_clear) begin
      rcv_done_count   <= 0;
      rcv_error_seen   <= 1'b0;
      comb_done_count  <= 0;
      comb_done_cycle  <= 0;
      beats_in_job     <= 0;
      first_beat_cycle <= 0;
      last_beat_cycle  <= 0;
      job_cycle        <= 0;
      overlap_cycles   <= 0;
    end else if (rst_n) begin
      if (app_valid && harq_req_valid && harq_req_ready) begin
        overlap_cycles <= overlap_cycles + 1;
      end
      if (rcv_done) begin
        rcv_done_count <= rcv_done_count + 1;
        rcv_error_seen <= rcv_length_error;
      end
      if (comb_done) begin
        comb_done_count <= comb_done_count + 1;
        comb_done_cycle <= cycle;
      end
      if (job_valid && job_ready) begin
        job_cycle    <= cycle;
        beats_in_job <= 0;
      end else if (llr_tvalid && llr_tready) begin
        if (beats_in_job == 0) begin
          first_beat_cycle <= cycle;
        end
        last_beat_cycle <= cycle;
        beats_in_job    <= beats_in_job + 1;
      end
    end
  end

  // the loader reads only words of its region
  int read_errors;

  always @(posedge clk) begin
    if (monitor_clear) begin
      read_errors <= 0;
    end else if (rst_n && u_harq.load_read && (int'(u_harq.load_addr) < load_region_first ||
                                      int'(u_harq.load_addr) >= load_region_end)) begin
      $display("error: load read of word %0d outside the region [%0d, %0d)", u_harq.load_addr,
               load_region_first, load_region_end);
      read_errors <= read_errors + 1;
    end
  end

  always @(posedge clk) begin
    if (monitor_clear) begin
      app_count       <= 0;
      load_done_count <= 0;
      monitor_errors  <= 0;
    end else if (rst_n && app_valid) begin
      automatic int group = app_count - load_first_app;
      automatic bit bad = 1'b0;
      app_count <= app_count + 1;
      if (group >= load_groups) begin
        $display("error: APP write with no load expected at cycle %0d", cycle);
        bad = 1'b1;
      end else begin
        if (int'(app.col) != group / load_words || int'(app.group) != group % load_words) begin
          $display("error: APP write %0d is column %0d group %0d, expected %0d %0d", group,
                   app.col, app.group, group / load_words, group % load_words);
          bad = 1'b1;
        end
        for (int lane = 0; lane < HARQ_LANES; lane++) begin
          if (!bad && int'($signed(app.data[lane])) != load_expect[group][lane]) begin
            $display("error: APP column %0d group %0d lane %0d is %0d, expected %0d",
                     group / load_words, group % load_words, lane, $signed(app.data[lane]),
                     load_expect[group][lane]);
            bad = 1'b1;
          end
        end
      end
      if (bad) begin
        monitor_errors <= monitor_errors + 1;
      end
    end
    if (!monitor_clear && rst_n && load_done) begin
      load_done_count <= load_done_count + 1;
      if (app_count + (app_valid ? 1 : 0) - load_first_app != load_groups) begin
        $display("error: load done after %0d of %0d groups", app_count - load_first_app,
                 load_groups);
        monitor_errors <= monitor_errors + 1;
      end
    end
  end

  // stream and job drivers
  int stream[STREAM_MAX];
  int sent_beats;
  int gap_percent;
  bit abort;

  task automatic send_stream();
    for (int beat = 0; beat < sent_beats && !abort; beat++) begin
      while ($urandom_range(
          99
      ) < gap_percent && !abort) begin
        llr_tvalid = 1'b0;
        llr_tdata  = {$urandom, $urandom};
        llr_tlast  = 1'($urandom);
        @(negedge clk);
      end
      llr_tvalid = 1'b1;
      llr_tlast  = beat == sent_beats - 1;
      llr_tdata  = {$urandom, $urandom};
      for (int lane = 0; lane < 8; lane++) begin
        llr_tdata[8*lane+:LLR_W] = LLR_W'(stream[8*beat+lane]);
      end
      @(posedge clk);
      while (!llr_tready && !abort) begin
        @(posedge clk);
      end
      @(negedge clk);
    end
    llr_tvalid = 1'b0;
    llr_tlast  = 1'b0;
  endtask

  bit job_taken;

  task automatic send_job(input rcv_job_t value);
    job_taken = 1'b0;
    if (!job_ready) begin
      $display("error: rate recovery busy at the start of a case");
      errors++;
    end
    job_valid = 1'b1;
    job       = value;
    @(posedge clk);
    while (!job_ready && !abort) begin
      @(posedge clk);
    end
    job_taken = job_ready;
    @(negedge clk);
    job_valid = 1'b0;
    job       = rcv_job_t'({12{$urandom}});
  endtask

  // buffer through the bank models
  function automatic int stored(input int address, input int lane);
    logic [HARQ_WORD_W-1:0] word;
    if (address % 2 == 0) begin
      word = u_harq.u_bank0.mem[address/2];
    end else begin
      word = u_harq.u_bank1.mem[address/2];
    end
    return int'($signed(word[LLR_W*lane+:LLR_W]));
  endfunction

  task automatic store(input int address, input int values[HARQ_LANES]);
    logic [HARQ_WORD_W-1:0] word;
    for (int lane = 0; lane < HARQ_LANES; lane++) begin
      word[LLR_W*lane+:LLR_W] = LLR_W'(values[lane]);
    end
    if (address % 2 == 0) begin
      u_harq.u_bank0.mem[address/2] = word;
    end else begin
      u_harq.u_bank1.mem[address/2] = word;
    end
  endtask

  int fd;

  function automatic int read_int();
    int value;
    if ($fscanf(fd, "%d", value) != 1) begin
      $fatal(1, "vector file ends early");
    end
    return value;
  endfunction

  task automatic step_init();
    int count;
    int address;
    int values  [HARQ_LANES];
    count = read_int();
    for (int word = 0; word < count; word++) begin
      address = read_int();
      for (int lane = 0; lane < HARQ_LANES; lane++) begin
        values[lane] = read_int();
      end
      store(address, values);
    end
  endtask

  // a load may run on while the next code block combines
  int load_done_target;

  task automatic finish_load();
    int waited;
    waited = 0;
    while (load_done_count < load_done_target && waited < 4 * LOAD_GROUPS_MAX) begin
      @(negedge clk);
      waited++;
    end
    if (load_done_count < load_done_target) begin
      $display("error: no load done within %0d cycles", waited);
      errors++;
    end
    load_done_target = load_done_count;
    load_cfg = load_cfg_t'({4{$urandom}});
  endtask

  // a load with a delay starts that many cycles after the next packet's job is taken
  int load_delay;

  task automatic start_load();
    load_first_app   = app_count;
    load_done_target = load_done_count + 1;
    load_start       = 1'b1;
    @(negedge clk);
    load_start = 1'b0;
  endtask

  task automatic delayed_load();
    int waited;
    waited = 0;
    while (!job_taken && waited < 100000) begin
      @(negedge clk);
      waited++;
    end
    repeat (load_delay) @(negedge clk);
    start_load();
    load_delay = 0;
  endtask

  task automatic step_load(input int index);
    int start;
    int delay;
    int errors_before;
    string what;
    errors_before = errors + monitor_errors + read_errors;
    delay = read_int();
    @(negedge clk);
    load_cfg.base = REGION_W'(read_int());
    load_cfg.z = Z_W'(read_int());
    load_cfg.words = GROUP_W'(read_int());
    load_cfg.cols = COL_W'(read_int());
    load_cfg.kp = KP_W'(read_int());
    load_cfg.k = KP_W'(read_int());
    load_cfg.ncb = NCB_W'(read_int());
    load_groups = int'(load_cfg.cols) * int'(load_cfg.words);
    load_region_first = int'(load_cfg.base);
    load_region_end = load_region_first +
        (int'(load_cfg.ncb) + int'(load_cfg.z) - 1) / int'(load_cfg.z) * int'(load_cfg.words);
    load_words = int'(load_cfg.words);
    for (int group = 0; group < load_groups; group++) begin
      for (int lane = 0; lane < HARQ_LANES; lane++) begin
        load_expect[group][lane] = read_int();
      end
    end
    what = $sformatf("load Z=%0d columns %0d", load_cfg.z, load_cfg.cols);
    if (delay == 0) begin
      start = cycle;
      start_load();
      finish_load();
      if (cycle - start > load_groups + LOAD_LATENCY) begin
        $display("error: load of %0d groups took %0d cycles", load_groups, cycle - start);
        errors++;
      end
      report(index, what, errors_before);
    end else begin
      load_delay          = delay;
      load_report_pending = 1'b1;
      load_errors_before  = errors_before;
      load_index          = index;
      load_what           = what;
    end
  endtask

  bit load_report_pending;
  int load_errors_before;
  int load_index;
  string load_what;

  task automatic report(input int index, input string what, input int errors_before);
    if (errors + monitor_errors + read_errors == errors_before) begin
      passed++;
      if (verbose) begin
        $display("case %0d passed: %s at cycle %0d", index, what, cycle);
      end
    end else begin
      failed++;
      $display("case %0d failed: %s", index, what);
    end
  endtask

  // reset in mid-packet, every port closed during it and the job port open right after
  task automatic pulse_reset(input int after, input int done_before);
    int waited;
    waited = 0;
    while (!job_taken && waited < after) begin
      @(negedge clk);
      waited++;
    end
    waited = 0;
    while (waited < after && rcv_done_count == done_before) begin
      @(negedge clk);
      waited++;
    end
    if (rcv_done_count != done_before) begin
      $display("error: packet finished before the reset");
      errors++;
    end
    rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      if (llr_tready || job_ready || harq_req_ready || rcv_req_valid || app_valid) begin
        $display("error: a port is open during reset");
        errors++;
      end
    end
    abort = 1'b1;
    rst_n = 1'b1;
    #1;
    if (!job_ready || harq_req_ready || llr_tready) begin
      $display("error: job port closed or another port open after reset");
      errors++;
    end
  endtask

  task automatic step_cb(input int index);
    int drop;
    int new_data;
    int base;
    int words;
    int reset_at;
    int expect_error;
    int measure;
    int check;
    int fields[35];
    int values[HARQ_LANES];
    int limit;
    int errors_before;
    int done_before;
    int comb_before;
    int overlap_before;
    bit overlapped;
    string label;
    rcv_job_t value;

    errors_before = errors + monitor_errors + read_errors;
    drop = read_int();
    new_data = read_int();
    base = read_int();
    words = read_int();
    gap_percent = read_int();
    ready_percent = read_int();
    measure = read_int();
    reset_at = read_int();
    expect_error = read_int();
    void'($fscanf(fd, "%s", label));
    for (int field = 0; field < 35; field++) begin
      fields[field] = read_int();
    end
    sent_beats = read_int();
    for (int index_value = 0; index_value < 8 * sent_beats; index_value++) begin
      stream[index_value] = read_int();
    end

    value = rcv_job_t'({12{$urandom}});
    value.drop = 1'(drop);
    value.combine = new_data == 0;
    value.qm = QM_W'(fields[0]);
    value.e = E_W'(fields[1]);
    value.beats = BEAT_W'(fields[2]);
    value.row_len = ROW_LEN_W'(fields[3]);
    value.z = Z_W'(fields[4]);
    value.words = GROUP_W'(fields[5]);
    value.ncb = NCB_W'(fields[6]);
    value.fill_start = NCB_W'(fields[7]);
    value.fill_end = NCB_W'(fields[8]);
    value.fill_end_pos.col = COL_W'(fields[9]);
    value.fill_end_pos.lane = LANE_W'(fields[10]);
    for (int row = 0; row < fields[0] && drop == 0; row++) begin
      value.row_start[row] = NCB_W'(fields[11+row]);
      value.row_start_pos[row].col = COL_W'(fields[19+row]);
      value.row_start_pos[row].lane = LANE_W'(fields[27+row]);
    end

    done_before = rcv_done_count;
    comb_before = comb_done_count;
    overlap_before = overlap_cycles;
    abort = 1'b0;
    overlapped = load_delay > 0;
    @(negedge clk);
    if (drop == 0) begin
      comb_start = 1'b1;
      comb_new   = 1'(new_data);
      comb_base  = REGION_W'(base);
      comb_words = REGION_WORD_W'(words);
      @(negedge clk);
      comb_start = 1'b0;
      comb_new   = 1'($urandom);
      comb_base  = REGION_W'($urandom);
      comb_words = REGION_WORD_W'($urandom);
    end

    limit = 40 * sent_beats + 20 * fields[2] + 4000;
    if (reset_at > 0) begin
      fork
        send_job(value);
        send_stream();
        pulse_reset(reset_at, done_before);
      join
    end else begin
      fork
        send_job(value);
        send_stream();
        if (load_delay > 0) begin
          delayed_load();
        end
      join
      begin
        int waited;
        waited = 0;
        while ((rcv_done_count == done_before || (drop == 0 && comb_done_count == comb_before)) &&
               waited < limit) begin
          @(negedge clk);
          waited++;
        end
      end
      if (rcv_done_count != done_before + 1) begin
        $display("error: %0d rate recovery done pulses", rcv_done_count - done_before);
        errors++;
      end else if (int'(rcv_error_seen) != expect_error) begin
        $display("error: length error %0d, expected %0d", rcv_error_seen, expect_error);
        errors++;
      end
      if (drop == 0 && comb_done_count != comb_before + 1) begin
        $display("error: %0d combine done pulses", comb_done_count - comb_before);
        errors++;
      end
      repeat (3) @(negedge clk);
      if (rcv_done_count != done_before + 1 || comb_done_count != comb_before + (drop == 0 ? 1 : 0)) begin
        $display("error: extra done pulses");
        errors++;
      end
    end

    check = read_int();
    if (check != 0) begin
      for (int word = 0; word < words; word++) begin
        for (int lane = 0; lane < HARQ_LANES; lane++) begin
          values[lane] = read_int();
        end
        for (int lane = 0; lane < HARQ_LANES; lane++) begin
          if (stored(base + word, lane) != values[lane]) begin
            $display("error: word %0d lane %0d is %0d, expected %0d", word, lane, stored(
                     base + word, lane), values[lane]);
            errors++;
            break;
          end
        end
      end
    end

    if (measure != 0) begin
      int span;
      span = last_beat_cycle - first_beat_cycle + 1;
      $display(
          "rate: Z=%0d QM=%0d E=%0d, %0d beats in %0d cycles, %0d.%02d soft bits a cycle, job to combine done %0d cycles",
          fields[4], fields[0], fields[1], fields[2], span, 8 * fields[2] / span,
          800 * fields[2] / span % 100, comb_done_cycle - job_cycle);
      if (fields[4] >= HARQ_LANES && span > fields[2]) begin
        $display("error: below one beat a cycle");
        errors++;
      end
    end

    if (load_report_pending) begin
      finish_load();
      if (overlapped) begin
        $display("overlap: %0d cycles with a load write and a request taken",
                 overlap_cycles - overlap_before);
        if (overlap_cycles == overlap_before) begin
          $display("error: the load did not overlap the combining");
          errors++;
        end
      end
      report(load_index, {load_what, " during the next packet"}, load_errors_before);
      load_report_pending = 1'b0;
    end
    report(index, $sformatf("%s Z=%0d QM=%0d E=%0d", label, fields[4], fields[0], fields[1]),
           errors_before);
  endtask

  initial begin
    string path;
    int kind;
    int index;

    errors = 0;
    passed = 0;
    failed = 0;
    cycle = 0;
    load_done_target = 0;
    load_delay = 0;
    job_taken = 1'b0;
    load_region_first = 0;
    load_region_end = 0;
    load_groups = 0;
    load_words = 1;
    load_first_app = 0;
    load_report_pending = 1'b0;
    ready_percent = 100;
    gap_percent = 0;
    abort = 1'b0;
    rst_n = 1'b0;
    llr_tvalid = 1'b0;
    llr_tdata = '0;
    llr_tlast = 1'b0;
    job_valid = 1'b0;
    job = '0;
    comb_start = 1'b0;
    comb_new = 1'b0;
    comb_base = '0;
    comb_words = '0;
    load_start = 1'b0;
    load_cfg = '0;

    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "no +vectors= file");
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end

    monitor_clear = 1'b1;
    @(negedge clk);
    monitor_clear = 1'b0;

    // no port opens during reset even with traffic waiting
    llr_tvalid = 1'b1;
    job_valid = 1'b1;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      if (llr_tready || job_ready || harq_req_ready || rcv_req_valid || app_valid) begin
        $display("error: a port is open during reset");
        errors++;
      end
    end
    llr_tvalid = 1'b0;
    job_valid  = 1'b0;
    rst_n      = 1'b1;
    @(negedge clk);

    index = 0;
    forever begin
      if ($fscanf(fd, "%d", kind) != 1 || kind < 0) begin
        break;
      end
      case (kind)
        STEP_INIT: step_init();
        STEP_CB: begin
          step_cb(index);
          index++;
        end
        STEP_LOAD: begin
          step_load(index);
          index++;
        end
        default:   $fatal(1, "unknown step %0d", kind);
      endcase
    end
    $fclose(fd);
    finish_load();

    if (index == 0) begin
      $display("error: no cases read");
      failed++;
    end
    if (errors + monitor_errors + read_errors != 0 && failed == 0) begin
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "combine unit test failed");
    end
    $finish;
  end

endmodule
