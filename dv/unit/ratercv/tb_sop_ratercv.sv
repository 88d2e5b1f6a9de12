module tb_sop_ratercv;
  import sop_pkg::*;

  localparam int HALVES = 2;
  localparam int TIMEOUT = 5000;
  localparam int WATCHDOG = 4 * TIMEOUT;
  localparam int FIRST_BEAT_MAX = 2;

  logic                   clk;
  logic                   rst_n;
  logic                   llr_tvalid;
  logic                   llr_tready;
  logic [     WORD_W-1:0] llr_tdata;
  logic                   llr_tlast;
  logic                   cmd_valid;
  logic                   cmd_ready;
  logic                   cmd_drop;
  logic [      BUF_W-1:0] cmd_buf;
  job_t                   cmd_job;
  logic                   done_valid;
  logic                   done_len_err;
  logic                   chan_rd_en;
  logic [      BUF_W-1:0] chan_rd_buf;
  logic [CHAN_ADDR_W-1:0] chan_rd_addr;
  logic [     WORD_W-1:0] chan_rd_data_lo;
  logic [     WORD_W-1:0] chan_rd_data_hi;

  sop_ratercv dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_llr_tvalid     (llr_tvalid),
      .o_llr_tready     (llr_tready),
      .i_llr_tdata      (llr_tdata),
      .i_llr_tlast      (llr_tlast),
      .i_cmd_valid      (cmd_valid),
      .o_cmd_ready      (cmd_ready),
      .i_cmd_drop       (cmd_drop),
      .i_cmd_buf        (cmd_buf),
      .i_cmd_job        (cmd_job),
      .o_done_valid     (done_valid),
      .o_done_len_err   (done_len_err),
      .i_chan_rd_en     (chan_rd_en),
      .i_chan_rd_buf    (chan_rd_buf),
      .i_chan_rd_addr   (chan_rd_addr),
      .o_chan_rd_data_lo(chan_rd_data_lo),
      .o_chan_rd_data_hi(chan_rd_data_hi)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // expected buffer contents, one flag per lane for lanes that are known
  int expect_value[NUM_BUFS][HALVES][CHAN_DEPTH][LANES];
  bit expect_known[NUM_BUFS][HALVES][CHAN_DEPTH][LANES];

  int llr[E_MAX];
  int channel[N_MAX];
  int errors;
  int cycle;
  int case_cycle;

  // monitors
  int cmd_cycle;
  int first_beat_cycle;
  int done_cycle;
  int done_count;
  bit done_error;
  bit busy;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (cmd_valid && cmd_ready) begin
        cmd_cycle = cycle;
        first_beat_cycle = -1;
        busy = 1'b1;
      end
      if (llr_tvalid && llr_tready && first_beat_cycle < 0) begin
        first_beat_cycle = cycle;
      end
      if (llr_tvalid && llr_tready && !busy) begin
        $display("error: beat taken with no command at cycle %0d", cycle);
        errors++;
      end
      if (cmd_ready && busy && !(cmd_valid && cmd_ready)) begin
        $display("error: command ready during a packet at cycle %0d", cycle);
        errors++;
      end
      if (done_valid) begin
        if (!busy) begin
          $display("error: done without a command at cycle %0d", cycle);
          errors++;
        end
        done_cycle = cycle;
        done_error = done_len_err;
        done_count++;
        busy = 1'b0;
      end
    end
  end

  // decoder reads
  bit               background_on;
  logic [BUF_W-1:0] background_buf;
  bit               sweep_on;
  logic [BUF_W-1:0] sweep_buf;
  int               sweep_addr;
  bit               read_pending;
  logic [BUF_W-1:0] read_buf;
  int               read_addr;

  task automatic check_read();
    logic [WORD_W-1:0] data;
    for (int half = 0; half < HALVES; half++) begin
      data = half == 0 ? chan_rd_data_lo : chan_rd_data_hi;
      for (int lane = 0; lane < LANES; lane++) begin
        if (expect_known[read_buf][half][read_addr][lane] && int'($signed(
                data[lane*LLR_W+:LLR_W]
            )) != expect_value[read_buf][half][read_addr][lane]) begin
          $display("error: buffer %0d half %0d word %0d lane %0d is %0d, expected %0d", read_buf,
                   half, read_addr, lane, $signed(data[lane*LLR_W+:LLR_W]),
                   expect_value[read_buf][half][read_addr][lane]);
          errors++;
        end
      end
    end
  endtask

  always @(negedge clk) begin
    if (read_pending) begin
      check_read();
    end
    read_pending = 1'b0;
    chan_rd_en   = 1'b0;
    chan_rd_buf  = BUF_W'($urandom);
    chan_rd_addr = CHAN_ADDR_W'($urandom);
    if (sweep_on) begin
      chan_rd_en   = 1'b1;
      chan_rd_buf  = sweep_buf;
      chan_rd_addr = CHAN_ADDR_W'(sweep_addr);
      sweep_addr++;
      if (sweep_addr == CHAN_DEPTH) begin
        sweep_on = 1'b0;
      end
    end else if (background_on && $urandom_range(1) == 1) begin
      chan_rd_en  = 1'b1;
      chan_rd_buf = background_buf;
    end
    if (chan_rd_en) begin
      read_pending = 1'b1;
      read_buf     = chan_rd_buf;
      read_addr    = int'(chan_rd_addr);
    end
  end

  task automatic sweep(input int buffer);
    @(negedge clk);
    sweep_buf  = BUF_W'(buffer);
    sweep_addr = 0;
    sweep_on   = 1'b1;
    while (sweep_on || read_pending) begin
      @(negedge clk);
    end
  endtask

  // llr source
  function automatic logic [WORD_W-1:0] make_beat(input int beat, input int e);
    logic [WORD_W-1:0] word;
    word = {$urandom, $urandom};
    for (int lane = 0; lane < LANES; lane++) begin
      if (beat * LANES + lane < e) begin
        word[lane*LLR_W+:PORT_LLR_W] = PORT_LLR_W'(llr[beat*LANES+lane]);
      end
    end
    return word;
  endfunction

  task automatic send_packet(input int beats, input int e, input bit no_gaps);
    for (int beat = 0; beat < beats; beat++) begin
      if (!no_gaps) begin
        while ($urandom_range(
            3
        ) == 0) begin
          llr_tvalid = 1'b0;
          llr_tdata  = {$urandom, $urandom};
          llr_tlast  = 1'($urandom);
          @(negedge clk);
        end
      end
      llr_tvalid = 1'b1;
      llr_tdata  = make_beat(beat, e);
      llr_tlast  = beat == beats - 1;
      #1;
      while (!llr_tready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
    end
    llr_tvalid = 1'b0;
    llr_tlast  = 1'b0;
  endtask

  task automatic send_command(input bit drop, input int buffer, input int n_log, input int mode,
                              input int e, input int delay);
    repeat (delay) @(negedge clk);
    cmd_valid     = 1'b1;
    cmd_drop      = drop;
    cmd_buf       = BUF_W'(buffer);
    cmd_job       = '0;
    cmd_job.tag   = TAG_W'($urandom);
    cmd_job.rnti  = RNTI_W'($urandom);
    cmd_job.k     = K_W'($urandom);
    cmd_job.n_log = N_LOG_W'(n_log);
    cmd_job.mode  = rm_mode_e'(mode);
    cmd_job.e     = E_W'(e);
    #1;
    while (!cmd_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    cmd_valid = 1'b0;
    cmd_job   = job_t'({$urandom, $urandom, $urandom});
  endtask

  int passed;
  int failed;

  // a port that never becomes ready would hang the case
  always @(posedge clk) begin
    if (cycle - case_cycle > WATCHDOG) begin
      $display("error: watchdog, case stuck for %0d cycles", WATCHDOG);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "sop_ratercv unit test failed");
    end
  end

  task automatic run_case(input int index, input int kind, input int buffer, input int n_log,
                          input int mode, input int e, input int beats, input bit expect_error,
                          input bit no_gaps, input int bound);
    int errors_before;
    int done_before;
    int n;
    int wait_cycles;
    errors_before = errors;
    case_cycle = cycle;
    done_before = done_count;
    n = 1 << n_log;

    background_buf = kind == 1 ? BUF_W'($urandom) : BUF_W'(1 - buffer);
    background_on = 1'b1;
    fork
      send_packet(beats, e, no_gaps);
      send_command(kind == 1, buffer, n_log, mode, e, no_gaps ? 0 : $urandom_range(3));
    join
    wait_cycles = 0;
    while (done_count == done_before && wait_cycles < TIMEOUT) begin
      @(negedge clk);
      wait_cycles++;
    end
    background_on = 1'b0;

    if (done_count != done_before + 1) begin
      $display("error: case %0d got %0d done pulses", index, done_count - done_before);
      errors++;
    end else if (done_error != expect_error) begin
      $display("error: case %0d length error %0d, expected %0d", index, done_error, expect_error);
      errors++;
    end

    // a load replaces positions below N, a failed load leaves the buffer undefined
    if (kind == 0) begin
      for (int half = 0; half < HALVES; half++) begin
        for (int word = 0; word < CHAN_DEPTH; word++) begin
          for (int lane = 0; lane < LANES; lane++) begin
            int position;
            position = half * n / 2 + word * LANES + lane;
            if (expect_error) begin
              expect_known[buffer][half][word][lane] = 1'b0;
            end else if (word * LANES + lane < n / 2) begin
              expect_value[buffer][half][word][lane] = channel[position];
              expect_known[buffer][half][word][lane] = 1'b1;
            end
          end
        end
      end
    end
    sweep(0);
    sweep(1);

    if (bound > 0 && done_cycle - cmd_cycle > bound) begin
      $display("error: case %0d took %0d cycles, bound %0d", index, done_cycle - cmd_cycle, bound);
      errors++;
    end
    if (bound > 0 && (first_beat_cycle < 0 || first_beat_cycle - cmd_cycle > FIRST_BEAT_MAX)) begin
      $display("error: case %0d first beat at %0d cycles", index, first_beat_cycle - cmd_cycle);
      errors++;
    end
    if (bound > 0) begin
      $display("throughput: N=%0d mode %0d E=%0d beats %0d, %0d cycles from command to done", n,
               mode, e, beats, done_cycle - cmd_cycle);
    end

    if (errors == errors_before) begin
      passed++;
    end else begin
      failed++;
      $display("case %0d failed: kind %0d buffer %0d N %0d mode %0d E %0d beats %0d", index, kind,
               buffer, n, mode, e, beats);
    end
  endtask

  initial begin
    string path;
    int fd;
    int index;
    int kind;
    int buffer;
    int n_log;
    int mode;
    int e;
    int beats;
    int expect_error;
    int no_gaps;
    int bound;
    int count;

    errors = 0;
    cycle = 0;
    case_cycle = 0;
    done_count = 0;
    busy = 1'b0;
    first_beat_cycle = -1;
    passed = 0;
    failed = 0;
    background_on = 1'b0;
    sweep_on = 1'b0;
    read_pending = 1'b0;
    rst_n = 1'b0;
    llr_tvalid = 1'b0;
    llr_tdata = '0;
    llr_tlast = 1'b0;
    cmd_valid = 1'b0;
    cmd_drop = 1'b0;
    cmd_buf = '0;
    cmd_job = '0;
    for (int buffer_index = 0; buffer_index < NUM_BUFS; buffer_index++) begin
      expect_known[buffer_index] = '{default: '{default: '{default: 1'b0}}};
    end

    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "no +vectors= file");
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end

    // the port must stay closed during reset even with a beat waiting
    llr_tvalid = 1'b1;
    repeat (4) begin
      @(negedge clk);
      if (llr_tready || cmd_ready) begin
        $display("error: ready during reset");
        errors++;
      end
    end
    llr_tvalid = 1'b0;
    rst_n = 1'b1;
    @(negedge clk);

    index = 0;
    forever begin
      count = $fscanf(fd, "%d", kind);
      if (count != 1 || kind < 0) begin
        break;
      end
      count = $fscanf(fd, "%d %d %d %d %d %d %d %d", buffer, n_log, mode, e, beats, expect_error,
                      no_gaps, bound);
      for (int k = 0; k < e; k++) begin
        count = $fscanf(fd, "%d", llr[k]);
      end
      if (kind == 0 && expect_error == 0) begin
        for (int position = 0; position < (1 << n_log); position++) begin
          count = $fscanf(fd, "%d", channel[position]);
        end
      end
      run_case(index, kind, buffer, n_log, mode, e, beats, expect_error != 0, no_gaps != 0, bound);
      index++;
    end
    $fclose(fd);

    if (index == 0) begin
      $display("error: no cases read");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "sop_ratercv unit test failed");
    end
    $finish;
  end

endmodule
