module sop_tb_top;
  import sop_pkg::*;
  import sop_tb_pkg::*;

  localparam realtime HALF_PERIOD = 1.5625ns;
  localparam int START_SLACK = 400;
  localparam int MAX_CYCLES = 5_000_000;
  localparam int VERBOSE_LIMIT = 10;

  logic                   clk;
  logic                   rst_n;

  logic                   axil_awvalid;
  logic                   axil_awready;
  logic [AXIL_ADDR_W-1:0] axil_awaddr;
  logic                   axil_wvalid;
  logic                   axil_wready;
  logic [AXIL_DATA_W-1:0] axil_wdata;
  logic [            3:0] axil_wstrb;
  logic                   axil_bvalid;
  logic                   axil_bready;
  logic [            1:0] axil_bresp;
  logic                   axil_arvalid;
  logic                   axil_arready;
  logic [AXIL_ADDR_W-1:0] axil_araddr;
  logic                   axil_rvalid;
  logic                   axil_rready;
  logic [AXIL_DATA_W-1:0] axil_rdata;
  logic [            1:0] axil_rresp;

  logic                   job_tvalid;
  logic                   job_tready;
  logic [     WORD_W-1:0] job_tdata;

  logic                   llr_tvalid;
  logic                   llr_tready;
  logic [     WORD_W-1:0] llr_tdata;
  logic                   llr_tlast;

  logic                   res_tvalid;
  logic                   res_tready;
  logic [     WORD_W-1:0] res_tdata;
  logic                   res_tlast;

  logic                   irq;

  sop_top u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_axil_awvalid(axil_awvalid),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr (axil_awaddr),
      .i_axil_awprot (3'b000),
      .i_axil_wvalid (axil_wvalid),
      .o_axil_wready (axil_wready),
      .i_axil_wdata  (axil_wdata),
      .i_axil_wstrb  (axil_wstrb),
      .o_axil_bvalid (axil_bvalid),
      .i_axil_bready (axil_bready),
      .o_axil_bresp  (axil_bresp),
      .i_axil_arvalid(axil_arvalid),
      .o_axil_arready(axil_arready),
      .i_axil_araddr (axil_araddr),
      .i_axil_arprot (3'b000),
      .o_axil_rvalid (axil_rvalid),
      .i_axil_rready (axil_rready),
      .o_axil_rdata  (axil_rdata),
      .o_axil_rresp  (axil_rresp),
      .i_job_tvalid  (job_tvalid),
      .o_job_tready  (job_tready),
      .i_job_tdata   (job_tdata),
      .i_llr_tvalid  (llr_tvalid),
      .o_llr_tready  (llr_tready),
      .i_llr_tdata   (llr_tdata),
      .i_llr_tlast   (llr_tlast),
      .o_res_tvalid  (res_tvalid),
      .i_res_tready  (res_tready),
      .o_res_tdata   (res_tdata),
      .o_res_tlast   (res_tlast),
      .o_irq         (irq)
  );

  // clock and cycle count
  longint cycle;

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  initial cycle = 0;
  initial forever @(negedge clk) cycle++;

  // Processes that wake on a rising edge read these copies. They are taken on
  // the falling edge, so they hold the values the design saw at that edge
  // whatever order the simulator resumes processes in.
  // low until the first sample, so monitors ignore the random start-up values
  logic rst_n_s = 1'b0;
  logic job_tvalid_s;
  logic job_tready_s;
  logic llr_tvalid_s;
  logic llr_tready_s;
  logic res_tvalid_s;
  logic res_tready_s;
  logic irq_s;

  initial
    forever begin
      @(negedge clk);
      rst_n_s = rst_n;
      job_tvalid_s = job_tvalid;
      job_tready_s = job_tready;
      llr_tvalid_s = llr_tvalid;
      llr_tready_s = llr_tready;
      res_tvalid_s = res_tvalid;
      res_tready_s = res_tready;
      irq_s = irq;
    end

  // bus-functional models
  sop_tb_axil_master u_axil (
      .i_clk    (clk),
      .i_cycle  (cycle),
      .o_awvalid(axil_awvalid),
      .i_awready(axil_awready),
      .o_awaddr (axil_awaddr),
      .o_wvalid (axil_wvalid),
      .i_wready (axil_wready),
      .o_wdata  (axil_wdata),
      .o_wstrb  (axil_wstrb),
      .i_bvalid (axil_bvalid),
      .o_bready (axil_bready),
      .i_bresp  (axil_bresp),
      .o_arvalid(axil_arvalid),
      .i_arready(axil_arready),
      .o_araddr (axil_araddr),
      .i_rvalid (axil_rvalid),
      .o_rready (axil_rready),
      .i_rdata  (axil_rdata),
      .i_rresp  (axil_rresp)
  );

  sop_tb_job_source u_job (
      .i_clk   (clk),
      .i_cycle (cycle),
      .o_tvalid(job_tvalid),
      .i_tready(job_tready),
      .o_tdata (job_tdata)
  );

  sop_tb_llr_source u_llr (
      .i_clk   (clk),
      .i_cycle (cycle),
      .o_tvalid(llr_tvalid),
      .i_tready(llr_tready),
      .o_tdata (llr_tdata),
      .o_tlast (llr_tlast)
  );

  sop_tb_result_sink u_sink (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_cycle (cycle),
      .i_tvalid(res_tvalid),
      .o_tready(res_tready),
      .i_tdata (res_tdata),
      .i_tlast (res_tlast)
  );

  // test settings
  string test_name;
  string vector_path;
  int seed;

  // candidate store
  logic [WORD_W-1:0] vector_descriptor[$];
  int vector_beat_first[$];
  int vector_beat_count[$];
  logic [WORD_W-1:0] vector_header[$];
  int vector_payload_first[$];
  int vector_payload_count[$];
  logic [WORD_W-1:0] beat_store[$];
  logic [WORD_W-1:0] payload_store[$];
  int file_vectors;

  // submissions, one ticket each
  int ticket_vector[$];
  longint ticket_header_cycle[$];
  longint ticket_last_cycle[$];
  int expected_queue[$];

  // results and checks
  int candidates_passed;
  int candidates_failed;
  int check_errors;
  int verbose_count;
  int count_results;
  int count_pass;
  int count_fail;
  int count_early_stop;
  int count_error;
  bit first_error_valid;
  logic [TAG_W-1:0] first_error_tag;
  logic [2:0] first_error_status;
  int watchdog_count;
  int stall_count;

  function automatic void check_error(string message);
    check_errors++;
    $display("[%0d] ERROR: %s", cycle, message);
  endfunction

  // vector reader
  function automatic bit next_line(int fd, output string line, inout int line_number);
    string token;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      if ($sscanf(line, "%s", token) != 1) continue;
      if (token.getc(0) == "#") continue;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [WORD_W-1:0] read_word(int fd, string path, inout int line_number);
    string line;
    logic [WORD_W-1:0] word;
    if (!next_line(fd, line, line_number)) $fatal(1, "%s: file ends inside a block", path);
    if ($sscanf(line, "%h", word) != 1) $fatal(1, "%s:%0d: expected a word", path, line_number);
    return word;
  endfunction

  function automatic void read_vectors(string path);
    int fd;
    int line_number = 0;
    string line;
    string token;
    logic [WORD_W-1:0] word;
    int count;
    bit open_block = 1'b0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open vector file '%s'", path);
    while (next_line(
        fd, line, line_number
    )) begin
      void'($sscanf(line, "%s", token));
      if (token == "J") begin
        if (open_block) $fatal(1, "%s:%0d: block without an X line", path, line_number);
        if ($sscanf(line, "J %h", word) != 1) $fatal(1, "%s:%0d: bad J line", path, line_number);
        vector_descriptor.push_back(word);
        vector_beat_first.push_back(beat_store.size());
        vector_beat_count.push_back(0);
        open_block = 1'b1;
      end else if (token == "L") begin
        if (!open_block) $fatal(1, "%s:%0d: L line outside a block", path, line_number);
        if ($sscanf(line, "L %d", count) != 1) $fatal(1, "%s:%0d: bad L line", path, line_number);
        for (int i = 0; i < count; i++) beat_store.push_back(read_word(fd, path, line_number));
        vector_beat_count[$] = count;
      end else if (token == "X") begin
        if (!open_block) $fatal(1, "%s:%0d: X line outside a block", path, line_number);
        if ($sscanf(line, "X %h %d", word, count) != 2) begin
          $fatal(1, "%s:%0d: bad X line", path, line_number);
        end
        vector_header.push_back(word);
        vector_payload_first.push_back(payload_store.size());
        vector_payload_count.push_back(count);
        for (int i = 0; i < count; i++) payload_store.push_back(read_word(fd, path, line_number));
        open_block = 1'b0;
      end else begin
        $fatal(1, "%s:%0d: unknown line '%s'", path, line_number, token);
      end
    end
    if (open_block) $fatal(1, "%s: last block has no X line", path);
    $fclose(fd);
    file_vectors = vector_descriptor.size();
    $display("read %0d candidates from %s", file_vectors, path);
  endfunction

  // candidate built by the testbench, random LLRs
  function automatic int add_candidate(logic [WORD_W-1:0] descriptor, int beats,
                                       logic [WORD_W-1:0] header);
    vector_descriptor.push_back(descriptor);
    vector_beat_first.push_back(beat_store.size());
    vector_beat_count.push_back(beats);
    for (int i = 0; i < beats; i++) beat_store.push_back(random_word());
    vector_header.push_back(header);
    vector_payload_first.push_back(payload_store.size());
    vector_payload_count.push_back(0);
    return vector_descriptor.size() - 1;
  endfunction

  function automatic int submit(int index);
    int ticket = ticket_vector.size();
    int first = vector_beat_first[index];
    int count = vector_beat_count[index];
    ticket_vector.push_back(index);
    ticket_header_cycle.push_back(-1);
    ticket_last_cycle.push_back(-1);
    u_job.push(ticket, vector_descriptor[index]);
    if (count != 0) begin
      u_llr.push(ticket, descriptor_e(vector_descriptor[index]), beat_store[first:first+count-1]);
    end
    expected_queue.push_back(ticket);
    return ticket;
  endfunction

  function automatic void submit_all();
    for (int i = 0; i < file_vectors; i++) void'(submit(i));
  endfunction

  // The stream models run from here, in the order job, llr, result, so that
  // they draw their random numbers in that order within a cycle.
  initial u_job.run();
  initial u_llr.run();

  function automatic bit job_done(int ticket);
    return u_job.accept_cycle(ticket) >= 0;
  endfunction

  function automatic bit packet_done(int ticket);
    return vector_beat_count[ticket_vector[ticket]] == 0 || u_llr.last_beat_cycle(ticket) >= 0;
  endfunction

  // scoreboard
  function automatic void tally(logic [2:0] status, logic [TAG_W-1:0] tag);
    count_results++;
    case (result_status_e'(status))
      ST_PASS: count_pass++;
      ST_FAIL: count_fail++;
      ST_EARLY_STOP: count_early_stop++;
      default: begin
        count_error++;
        if (!first_error_valid) begin
          first_error_valid  = 1'b1;
          first_error_tag    = tag;
          first_error_status = status;
        end
      end
    endcase
  endfunction

  function automatic void clear_tallies();
    count_results = 0;
    count_pass = 0;
    count_fail = 0;
    count_early_stop = 0;
    count_error = 0;
    first_error_valid = 1'b0;
    first_error_tag = '0;
    first_error_status = '0;
  endfunction

  function automatic void check_result(logic [WORD_W-1:0] packet[$], longint header_cycle);
    int ticket;
    int index;
    logic [WORD_W-1:0] descriptor;
    logic [WORD_W-1:0] expected;
    logic [WORD_W-1:0] mask;
    result_status_e status;
    int cycles;
    bit good = 1'b1;
    string why = "";

    status = result_status_e'(packet[0][2:0]);
    cycles = int'(packet[0][47:32]);
    tally(packet[0][2:0], packet[0][63:48]);
    watchdog_count = 0;
    if (expected_queue.size() == 0) begin
      check_error($sformatf("result without a pending candidate: header %016h", packet[0]));
      return;
    end
    ticket = expected_queue.pop_front();
    index = ticket_vector[ticket];
    descriptor = vector_descriptor[index];
    expected = vector_header[index];
    ticket_header_cycle[ticket] = header_cycle;
    ticket_last_cycle[ticket] = cycle;

    // cycles is free only for decoded results
    mask = (expected[2:0] <= 3'(ST_EARLY_STOP)) ? ~HEADER_CYCLES_MASK : '1;
    if ((packet[0] & mask) != (expected & mask)) begin
      good = 1'b0;
      why  = $sformatf("header %016h, expected %016h", packet[0], expected);
    end else if (packet.size() != 1 + vector_payload_count[index]) begin
      good = 1'b0;
      why  = $sformatf("%0d beats, expected %0d", packet.size(), 1 + vector_payload_count[index]);
    end else begin
      for (int i = 0; i < vector_payload_count[index]; i++) begin
        if (packet[1+i] != payload_store[vector_payload_first[index]+i]) begin
          good = 1'b0;
          why = $sformatf(
              "payload beat %0d %016h, expected %016h",
              i,
              packet[1+i],
              payload_store[vector_payload_first[index]+i]
          );
          break;
        end
      end
    end

    if (good && status <= ST_EARLY_STOP && descriptor_ok(descriptor)) begin
      int bound = cycle_bound(descriptor_k(descriptor), descriptor_e(descriptor));
      if (cycles > bound) begin
        good = 1'b0;
        why  = $sformatf("cycles %0d over the bound %0d", cycles, bound);
      end
    end

    if (good) begin
      candidates_passed++;
    end else begin
      candidates_failed++;
      if (verbose_count < VERBOSE_LIMIT) begin
        $display("[%0d] MISMATCH candidate %0d (descriptor %016h): %s", cycle, index, descriptor,
                 why);
      end
      verbose_count++;
    end
  endfunction

  initial begin : scoreboard
    logic [WORD_W-1:0] packet[$];
    longint header_cycle;
    forever begin
      u_sink.receive(packet, header_cycle);
      check_result(packet, header_cycle);
    end
  end

  // watchdogs
  function automatic void fail_now(string message);
    $display("[%0d] ERROR: %s", cycle, message);
    check_errors++;
    if (expected_queue.size() != 0) begin
      $display("oldest pending descriptor %016h, job %0b, packet %0b, %0d of %0d beats sent",
               vector_descriptor[ticket_vector[expected_queue[0]]], job_done(expected_queue[0]),
               packet_done(expected_queue[0]), u_llr.beats_sent, u_llr.beats_total);
    end
    $display("ports: job %b%b llr %b%b res %b%b", job_tvalid_s, job_tready_s, llr_tvalid_s,
             llr_tready_s, res_tvalid_s, res_tready_s);
    $display("%s: %0d passed, %0d failed", test_name, candidates_passed,
             candidates_failed + expected_queue.size());
    $fatal(1, "%s failed", test_name);
  endfunction

  initial begin : watchdog
    forever begin
      @(posedge clk);
      if ((job_tvalid_s && job_tready_s) || (llr_tvalid_s && llr_tready_s) || (res_tvalid_s && res_tready_s)) begin
        stall_count = 0;
      end else if (rst_n_s && res_tready_s && (expected_queue.size() != 0 || u_job.busy || u_llr.busy)) begin
        stall_count++;
      end
      if (stall_count > 2 * cycle_bound(K_MAX, E_MAX) + START_SLACK) begin
        fail_now($sformatf("no transfer on any stream for %0d cycles", stall_count));
      end

      if (!rst_n_s || expected_queue.size() == 0) begin
        watchdog_count = 0;
      end else begin
        int ticket;
        logic [WORD_W-1:0] descriptor;
        int limit;
        ticket = expected_queue[0];
        descriptor = vector_descriptor[ticket_vector[ticket]];
        limit = START_SLACK;
        if (descriptor_ok(descriptor)) begin
          limit += cycle_bound(descriptor_k(descriptor), descriptor_e(descriptor));
        end
        if (job_done(ticket) && packet_done(ticket) && res_tready_s) watchdog_count++;
        if (watchdog_count > limit) begin
          fail_now($sformatf(
                   "watchdog: no result for descriptor %016h within %0d cycles", descriptor, limit
                   ));
        end
      end

      if (cycle > longint'(MAX_CYCLES)) fail_now("simulation cycle limit reached");
    end
  end

  // axi4-lite access
  task automatic axil_write(input logic [AXIL_ADDR_W-1:0] address,
                            input logic [AXIL_DATA_W-1:0] data, input logic [3:0] strobe,
                            input int address_delay, input int data_delay,
                            output logic [1:0] response);
    u_axil.write(address, data, strobe, address_delay, data_delay, response);
    if (u_axil.failure != "") fail_now(u_axil.failure);
  endtask

  task automatic axil_read(input logic [AXIL_ADDR_W-1:0] address,
                           output logic [AXIL_DATA_W-1:0] data, output logic [1:0] response);
    u_axil.read(address, data, response);
    if (u_axil.failure != "") fail_now(u_axil.failure);
    if (u_axil.read_data_cycle != u_axil.read_accept_cycle + 1) begin
      check_error($sformatf("read of %02h: RVALID not in the cycle after the AR handshake", address
                  ));
    end
  endtask

  task automatic reg_write(
      input logic [AXIL_ADDR_W-1:0] address, input logic [AXIL_DATA_W-1:0] data,
      input logic [1:0] expected_response = RESP_OKAY, input logic [3:0] strobe = 4'hF);
    logic [1:0] response;
    axil_write(address, data, strobe, 0, 0, response);
    if (response != expected_response) begin
      check_error($sformatf(
                  "write to %02h: response %b, expected %b", address, response, expected_response));
    end
  endtask

  task automatic reg_read(input logic [AXIL_ADDR_W-1:0] address,
                          output logic [AXIL_DATA_W-1:0] data,
                          input logic [1:0] expected_response = RESP_OKAY);
    logic [1:0] response;
    axil_read(address, data, response);
    if (response != expected_response) begin
      check_error($sformatf(
                  "read of %02h: response %b, expected %b", address, response, expected_response));
    end
  endtask

  task automatic reg_expect(input logic [AXIL_ADDR_W-1:0] address,
                            input logic [AXIL_DATA_W-1:0] expected, input string name,
                            input logic [AXIL_DATA_W-1:0] mask = '1);
    logic [AXIL_DATA_W-1:0] data;
    reg_read(address, data);
    if ((data & mask) != (expected & mask)) begin
      check_error($sformatf("%s reads %08h, expected %08h (mask %08h)", name, data, expected, mask
                  ));
    end
  endtask

  // reset and idle
  // Flush half a cycle after the reset edge, so that a transfer completed on
  // that edge is still checked and nothing popped on it survives the reset.
  task automatic assert_reset();
    rst_n <= 1'b0;
    @(negedge clk);
    u_job.flush();
    u_llr.flush();
    expected_queue.delete();
    clear_tallies();
  endtask

  task automatic reset_block(int cycles);
    assert_reset();
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_idle();
    while (expected_queue.size() != 0 || u_job.pending() != 0 || u_llr.pending() != 0 ||
           u_job.busy || u_llr.busy) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  // counters, interrupt and status against the results seen
  task automatic check_registers();
    logic [AXIL_DATA_W-1:0] irq_status;
    logic [AXIL_DATA_W-1:0] irq_enable;
    logic [AXIL_DATA_W-1:0] capture;
    reg_expect(REG_CNT_RESULTS, count_results, "CNT_RESULTS");
    reg_expect(REG_CNT_PASS, count_pass, "CNT_PASS");
    reg_expect(REG_CNT_FAIL, count_fail, "CNT_FAIL");
    reg_expect(REG_CNT_EARLY_STOP, count_early_stop, "CNT_EARLY_STOP");
    reg_expect(REG_CNT_ERROR, count_error, "CNT_ERROR");
    reg_expect(REG_STATUS, 0, "STATUS when idle", 32'h0000_071F);

    reg_read(REG_IRQ_STATUS, irq_status);
    if (irq_status[IRQ_DONE] != (count_pass + count_fail + count_early_stop != 0)) begin
      check_error($sformatf("IRQ_STATUS.DONE is %0b", irq_status[IRQ_DONE]));
    end
    if (irq_status[IRQ_ERROR] != (count_error != 0)) begin
      check_error($sformatf("IRQ_STATUS.ERROR is %0b", irq_status[IRQ_ERROR]));
    end
    reg_read(REG_IRQ_ENABLE, irq_enable);
    if (irq_s != |(irq_status[1:0] & irq_enable[1:0])) begin
      check_error(
          $sformatf(
          "o_irq is %0b with IRQ_STATUS %08h and IRQ_ENABLE %08h", irq_s, irq_status, irq_enable));
    end

    reg_read(REG_ERR_CAPTURE, capture);
    if (capture[ERR_CAPTURE_VALID] != first_error_valid) begin
      check_error($sformatf("ERR_CAPTURE.VALID is %0b", capture[ERR_CAPTURE_VALID]));
    end else if (first_error_valid &&
                 (capture[15:0] != first_error_tag || capture[18:16] != first_error_status)) begin
      check_error($sformatf(
                  "ERR_CAPTURE %08h, expected tag %04h status %0d",
                  capture,
                  first_error_tag,
                  first_error_status
                  ));
    end
  endtask

  task automatic finish_test();
    int failed = candidates_failed + expected_queue.size();
    if (expected_queue.size() != 0) begin
      check_error($sformatf("%0d candidates without a result", expected_queue.size()));
    end
    $display("%s: %0d passed, %0d failed", test_name, candidates_passed, failed);
    if (failed != 0 || check_errors != 0) begin
      $fatal(1, "%s failed with %0d check errors", test_name, check_errors);
    end
    $finish;
  endtask

  // tests
  task automatic test_stream();
    submit_all();
    wait_idle();
    check_registers();
  endtask

  task automatic test_backpressure();
    u_llr.vary_gaps   = 1'b1;
    u_sink.vary_ready = 1'b1;
    u_job.gap_percent = 30;
    submit_all();
    wait_idle();
    u_llr.vary_gaps = 1'b0;
    u_sink.vary_ready = 1'b0;
    u_sink.ready_percent = 100;
    check_registers();
  endtask

  task automatic test_latency();
    for (int i = 0; i < file_vectors; i++) begin
      int ticket = submit(i);
      int k = descriptor_k(vector_descriptor[i]);
      int e = descriptor_e(vector_descriptor[i]);
      longint latency;
      wait_idle();
      latency = ticket_header_cycle[ticket] - u_llr.last_beat_cycle(ticket);
      $display("latency: %0d cycles (N = %0d, K = %0d, E = %0d)", latency, 1 << code_log(k, e), k,
               e);
      if (code_log(k, e) == N_LOG_MAX && k == K_MAX && latency > longint'(LATENCY_TARGET)) begin
        check_error($sformatf("latency %0d over the target %0d", latency, LATENCY_TARGET));
      end
    end
    check_registers();
  endtask

  task automatic test_throughput();
    int first;
    longint elapsed;
    first = submit(0);
    for (int i = 1; i < file_vectors; i++) void'(submit(i));
    wait_idle();
    elapsed = ticket_last_cycle[ticket_vector.size()-1] - u_job.accept_cycle(first);
    $display("throughput: %0d cycles for %0d candidates", elapsed, file_vectors);
    if (file_vectors != THROUGHPUT_CANDIDATES) begin
      check_error(
          $sformatf(
          "the throughput set has %0d candidates, not %0d", file_vectors, THROUGHPUT_CANDIDATES));
    end else if (elapsed > longint'(THROUGHPUT_TARGET)) begin
      check_error($sformatf("throughput %0d cycles over the target %0d", elapsed, THROUGHPUT_TARGET
                  ));
    end
    check_registers();
  endtask

  task automatic test_result_stall();
    logic [AXIL_DATA_W-1:0] status;
    int waited = 0;
    int hold = 3 * cycle_bound(K_MAX, E_MAX);
    u_sink.stall = 1'b1;
    submit_all();

    while (!(u_job.busy && u_job.wait_cycles > 32)) begin
      @(posedge clk);
      waited++;
      if (waited > hold) begin
        check_error($sformatf("descriptor queue never filled with %0d candidates", file_vectors));
        break;
      end
    end
    // the first result takes a whole decode to reach the stalled port
    while (!res_tvalid_s && waited <= hold) begin
      @(posedge clk);
      waited++;
    end
    reg_read(REG_STATUS, status);
    if (status[4:0] != 5'(DESC_DEPTH)) begin
      check_error($sformatf("STATUS.DESC_COUNT is %0d with the job port stalled", status[4:0]));
    end
    if (!status[STATUS_RESULT_PENDING]) check_error("STATUS.RESULT_PENDING low during the stall");

    repeat (hold) @(posedge clk);
    reg_read(REG_STATUS, status);
    if (status[4:0] != 5'(DESC_DEPTH)) begin
      check_error($sformatf("STATUS.DESC_COUNT is %0d after the stall", status[4:0]));
    end

    u_sink.stall = 1'b0;
    u_sink.ready_percent = 70;
    wait_idle();
    u_sink.ready_percent = 100;
    check_registers();
  endtask

  task automatic first_cycle_access(int ticket);
    logic [1:0] write_response;
    logic [1:0] read_response;
    logic [AXIL_DATA_W-1:0] data;
    longint first_edge;
    longint job_cycle;
    longint first_beat_cycle;

    // job and llr models hold their first beat through reset
    rst_n <= 1'b1;
    first_edge = cycle + 1;
    fork
      axil_write(REG_IRQ_ENABLE, 32'h3, 4'hF, 0, 0, write_response);
      axil_read(REG_ID, data, read_response);
    join
    if (u_axil.write_accept_cycle != first_edge)
      check_error("AW and W not accepted in the first cycle after reset");
    if (u_axil.read_accept_cycle != first_edge)
      check_error("AR not accepted in the first cycle after reset");
    if (write_response != RESP_OKAY) check_error("write after reset: bad response");
    if (read_response != RESP_OKAY || data != ID_VALUE) begin
      check_error($sformatf("ID after reset reads %08h, response %b", data, read_response));
    end

    job_cycle = u_job.accept_cycle(ticket);
    first_beat_cycle = u_llr.first_beat_cycle(ticket);
    while (job_cycle < 0 || first_beat_cycle < 0) begin
      @(posedge clk);
      if (cycle > first_edge + longint'(cycle_bound(K_MAX, E_MAX)))
        fail_now("first candidate after reset stuck");
      job_cycle = u_job.accept_cycle(ticket);
      first_beat_cycle = u_llr.first_beat_cycle(ticket);
    end
    if (job_cycle != first_edge)
      check_error("job port did not accept in the first cycle after reset");
    if (first_beat_cycle - job_cycle > longint'(LLR_START_LIMIT)) begin
      check_error(
          $sformatf(
          "first LLR beat accepted %0d cycles after its descriptor", first_beat_cycle - job_cycle));
    end
  endtask

  task automatic test_reset_mid_traffic();
    int ticket;
    int waited = 0;
    int cut_index = -1;
    int first_index = -1;
    int limit = 4 * cycle_bound(K_MAX, E_MAX);
    if (file_vectors < 3) fail_now("reset_mid_traffic needs at least three candidates");

    // reset inside an llr packet
    submit_all();
    while (!(u_llr.busy && u_llr.id >= 1 && u_llr.beats_sent >= 1 &&
             u_llr.beats_sent < u_llr.beats_total)) begin
      @(posedge clk);
      waited++;
      if (waited > limit) fail_now("no llr packet in progress to cut");
    end
    repeat ($urandom_range(
        u_llr.beats_total - u_llr.beats_sent - 1
    )) begin
      if (u_llr.beats_sent < u_llr.beats_total - 1) @(posedge clk);
    end
    $display("[%0d] reset in beat %0d of %0d, %0d results before", cycle, u_llr.beats_sent,
             u_llr.beats_total, count_results);
    assert_reset();
    repeat ($urandom_range(2, 6)) @(posedge clk);
    for (int i = file_vectors - 1; i >= 0; i--) begin
      if (descriptor_ok(vector_descriptor[i]) && vector_beat_count[i] != 0) first_index = i;
    end
    if (first_index < 0)
      fail_now("reset_mid_traffic needs a candidate with an accepted descriptor");
    ticket = submit(first_index);
    @(posedge clk);
    first_cycle_access(ticket);
    for (int i = 0; i < file_vectors; i++) if (i != first_index) void'(submit(i));
    wait_idle();
    check_registers();

    // reset inside a result packet
    for (int i = 0; i < file_vectors; i++) begin
      if (vector_payload_count[i] != 0) begin
        cut_index = i;
        break;
      end
    end
    if (cut_index < 0) begin
      check_error("no candidate with payload beats to cut its result");
    end else begin
      u_sink.hold_after_header = 1'b1;
      void'(submit(cut_index));
      waited = 0;
      while (!u_sink.held) begin
        @(posedge clk);
        waited++;
        if (waited > limit) fail_now("no result header to cut");
      end
      u_sink.hold_after_header = 1'b0;
      $display("[%0d] reset inside a result packet", cycle);
      reset_block($urandom_range(1, 5));
      submit_all();
      wait_idle();
      check_registers();
    end
  endtask

  task automatic same_cycle_access(input logic [1:0] old_value, input logic [1:0] new_value,
                                   output bit together);
    logic [1:0] write_response;
    logic [1:0] read_response;
    logic [AXIL_DATA_W-1:0] data;
    logic [1:0] expected;
    fork
      axil_write(REG_IRQ_ENABLE, {30'b0, new_value}, 4'hF, 0, 0, write_response);
      axil_read(REG_IRQ_ENABLE, data, read_response);
    join
    together = (u_axil.write_accept_cycle == u_axil.read_accept_cycle);
    expected = (u_axil.read_accept_cycle <= u_axil.write_accept_cycle) ? old_value : new_value;
    if (data[1:0] != expected || write_response != RESP_OKAY || read_response != RESP_OKAY) begin
      check_error($sformatf(
                  "IRQ_ENABLE read with a write (read at %0d, write at %0d): %08h",
                  u_axil.read_accept_cycle,
                  u_axil.write_accept_cycle,
                  data
                  ));
    end
  endtask

  task automatic expect_irq(input logic level, input string when);
    repeat (2) @(posedge clk);
    if (irq_s != level) check_error($sformatf("o_irq is %0b %s", irq_s, when));
  endtask

  task automatic test_regs();
    logic [AXIL_ADDR_W-1:0] read_only[8] = '{
        REG_ID,
        REG_VERSION,
        REG_STATUS,
        REG_CNT_RESULTS,
        REG_CNT_PASS,
        REG_CNT_FAIL,
        REG_CNT_EARLY_STOP,
        REG_CNT_ERROR
    };
    logic [AXIL_DATA_W-1:0] read_only_value[8] = '{ID_VALUE, VERSION_VALUE, 0, 0, 0, 0, 0, 0};
    logic [AXIL_ADDR_W-1:0] unmapped[5] = '{8'h30, 8'h34, 8'h7C, 8'h80, 8'hFC};
    logic [1:0] response;
    logic [AXIL_DATA_W-1:0] data;
    bit together;
    bit together_seen = 1'b0;
    int decoded;

    // reset values
    foreach (read_only[i]) reg_expect(read_only[i], read_only_value[i], "reset value");
    reg_expect(REG_CTRL, 0, "CTRL reset value");
    reg_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS reset value");
    reg_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE reset value");
    reg_expect(REG_ERR_CAPTURE, 0, "ERR_CAPTURE reset value");
    if (irq_s) check_error("o_irq high after reset");

    // read-only registers ignore writes
    foreach (read_only[i]) begin
      reg_write(read_only[i], 32'hFFFF_FFFF);
      reg_expect(read_only[i], read_only_value[i], "read-only register after a write");
    end
    reg_write(REG_ERR_CAPTURE, 32'hFFFF_FFFF);
    reg_expect(REG_ERR_CAPTURE, 0, "ERR_CAPTURE after a write");
    reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    reg_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after clearing nothing");

    // unmapped addresses
    foreach (unmapped[i]) begin
      axil_read(unmapped[i], data, response);
      if (response != RESP_SLVERR || data != 0) begin
        check_error($sformatf(
                    "unmapped read of %02h: %08h, response %b", unmapped[i], data, response));
      end
      reg_write(unmapped[i], 32'hFFFF_FFFF, RESP_SLVERR);
    end
    reg_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after unmapped writes");
    reg_expect(REG_CTRL, 0, "CTRL after unmapped writes");

    // byte strobes and channel order
    reg_write(REG_IRQ_ENABLE, 32'h3);
    reg_expect(REG_IRQ_ENABLE, 3, "IRQ_ENABLE", 32'h3);
    reg_write(REG_IRQ_ENABLE, 32'h0, RESP_OKAY, 4'b0000);
    reg_expect(REG_IRQ_ENABLE, 3, "IRQ_ENABLE after a write without strobes", 32'h3);
    reg_write(REG_IRQ_ENABLE, 32'h0, RESP_OKAY, 4'b1110);
    reg_expect(REG_IRQ_ENABLE, 3, "IRQ_ENABLE after a write without byte 0", 32'h3);
    reg_write(REG_IRQ_ENABLE, 32'h0, RESP_OKAY, 4'b0001);
    reg_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after a byte 0 write", 32'h3);
    axil_write(REG_IRQ_ENABLE, 32'h1, 4'hF, 3, 0, response);
    reg_expect(REG_IRQ_ENABLE, 1, "IRQ_ENABLE after data ahead of address", 32'h3);
    axil_write(REG_IRQ_ENABLE, 32'h2, 4'hF, 0, 4, response);
    reg_expect(REG_IRQ_ENABLE, 2, "IRQ_ENABLE after address ahead of data", 32'h3);

    // read and write of one register together
    for (int i = 0; i < 4; i++) begin
      logic [1:0] old_value = (i % 2 == 0) ? 2'h2 : 2'h1;
      same_cycle_access(old_value, ~old_value, together);
      together_seen |= together;
      repeat (i) @(posedge clk);
    end
    if (!together_seen) check_error("a read and a write were never accepted in one cycle");
    reg_write(REG_IRQ_ENABLE, 32'h0);

    // error results, interrupt and capture
    void'(submit(
        add_candidate(
            make_descriptor(
                0, 0, 'h1234, 'hE001
            ),
            0,
            error_header(
                make_descriptor(0, 0, 0, 'hE001), ST_BAD_DESC))
    ));
    wait_idle();
    reg_expect(REG_IRQ_STATUS, 32'h2, "IRQ_STATUS after an error result", 32'h3);
    expect_irq(1'b0, "with IRQ_ENABLE 0");
    reg_write(REG_IRQ_ENABLE, 32'h2);
    expect_irq(1'b1, "with ERROR pending and enabled");
    reg_write(REG_IRQ_ENABLE, 32'h1);
    expect_irq(1'b0, "with only DONE enabled");
    reg_write(REG_IRQ_ENABLE, 32'h2);
    reg_write(REG_IRQ_STATUS, 32'h1);
    reg_expect(REG_IRQ_STATUS, 32'h2, "IRQ_STATUS after clearing DONE", 32'h3);
    expect_irq(1'b1, "after clearing DONE");
    reg_expect(REG_ERR_CAPTURE, 32'h8003_E001, "ERR_CAPTURE of the first error", 32'h8007_FFFF);

    begin
      logic [WORD_W-1:0] descriptor;
      descriptor = make_descriptor(0, 100, 1, 'hE002);
      void'(submit(add_candidate(descriptor, 13, error_header(descriptor, ST_BAD_DESC))));
      descriptor = make_descriptor(141, 300, 2, 'hE003);
      void'(submit(add_candidate(descriptor, 38, error_header(descriptor, ST_BAD_DESC))));
      descriptor = make_descriptor(10, 33, 3, 'hE004);
      void'(submit(add_candidate(descriptor, 5, error_header(descriptor, ST_BAD_DESC))));
      descriptor = make_descriptor(40, 2049, 4, 'hE005);
      void'(submit(add_candidate(descriptor, 257, error_header(descriptor, ST_BAD_DESC))));
      descriptor = make_descriptor(20, 100, 5, 'hE006);
      void'(submit(add_candidate(descriptor, 5, error_header(descriptor, ST_LENGTH_ERR))));
      descriptor = make_descriptor(20, 100, 6, 'hE007);
      void'(submit(add_candidate(descriptor, 14, error_header(descriptor, ST_LENGTH_ERR))));
      descriptor = make_descriptor(5, 0, 7, 'hE008);
      void'(submit(add_candidate(descriptor, 0, error_header(descriptor, ST_BAD_DESC))));
      wait_idle();
      reg_expect(REG_ERR_CAPTURE, 32'h8003_E001, "ERR_CAPTURE after later errors", 32'h8007_FFFF);
      reg_write(REG_ERR_CAPTURE, 32'h8000_0000);
      reg_expect(REG_ERR_CAPTURE, 32'h0, "ERR_CAPTURE after clearing VALID", 32'h8000_0000);
      descriptor = make_descriptor(24, 200, 8, 'hE009);
      void'(submit(add_candidate(descriptor, 2, error_header(descriptor, ST_LENGTH_ERR))));
      wait_idle();
      reg_expect(REG_ERR_CAPTURE, 32'h8004_E009, "ERR_CAPTURE after a new error", 32'h8007_FFFF);
    end
    reg_write(REG_IRQ_STATUS, 32'h2);
    reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing ERROR", 32'h3);
    expect_irq(1'b0, "after clearing ERROR");

    // decoded results
    for (int i = 0; i < file_vectors && i < 4; i++) void'(submit(i));
    wait_idle();
    decoded = count_pass + count_fail + count_early_stop;
    if (decoded == 0) begin
      check_error("no decoded result, DONE not checked");
    end else begin
      reg_expect(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after decoded results", 32'h3);
      reg_write(REG_IRQ_ENABLE, 32'h1);
      expect_irq(1'b1, "with DONE pending and enabled");
      reg_write(REG_IRQ_STATUS, 32'h1);
      expect_irq(1'b0, "after clearing DONE");
      reg_write(REG_IRQ_ENABLE, 32'h0);
    end
    reg_expect(REG_CNT_RESULTS, count_results, "CNT_RESULTS");
    reg_expect(REG_CNT_PASS, count_pass, "CNT_PASS");
    reg_expect(REG_CNT_FAIL, count_fail, "CNT_FAIL");
    reg_expect(REG_CNT_EARLY_STOP, count_early_stop, "CNT_EARLY_STOP");
    reg_expect(REG_CNT_ERROR, count_error, "CNT_ERROR");

    // counter clear
    reg_write(REG_CTRL, 32'h1);
    reg_expect(REG_CTRL, 0, "CTRL after CNT_CLEAR");
    reg_expect(REG_CNT_RESULTS, 0, "CNT_RESULTS after CNT_CLEAR");
    reg_expect(REG_CNT_PASS, 0, "CNT_PASS after CNT_CLEAR");
    reg_expect(REG_CNT_FAIL, 0, "CNT_FAIL after CNT_CLEAR");
    reg_expect(REG_CNT_EARLY_STOP, 0, "CNT_EARLY_STOP after CNT_CLEAR");
    reg_expect(REG_CNT_ERROR, 0, "CNT_ERROR after CNT_CLEAR");
    reg_expect(REG_STATUS, 0, "STATUS when idle", 32'h0000_071F);
  endtask

  initial begin : main
    rst_n = 1'b0;
    candidates_passed = 0;
    candidates_failed = 0;
    check_errors = 0;
    verbose_count = 0;
    watchdog_count = 0;
    stall_count = 0;
    file_vectors = 0;
    clear_tallies();

    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST given");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    if ($value$plusargs("VECTORS=%s", vector_path)) read_vectors(vector_path);
    else if (test_name != "regs") $fatal(1, "test %s needs +VECTORS", test_name);
    $display("test %s, seed %0d", test_name, seed);

    reset_block(4);
    case (test_name)
      "regs": test_regs();
      "result_stall": test_result_stall();
      "reset_mid_traffic": test_reset_mid_traffic();
      "backpressure": test_backpressure();
      "latency": test_latency();
      "throughput": test_throughput();
      "noiseless", "noisy", "errors", "wrong_rnti", "early_first_crc", "equal_metrics",
          "saturation", "n32_after_n512":
      test_stream();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    finish_test();
  end

  // port rules
  property quiet_in_reset;
    @(posedge clk) !rst_n |-> !(axil_awready || axil_wready || axil_arready || axil_bvalid ||
                               axil_rvalid || job_tready || llr_tready || res_tvalid);
  endproperty

  property result_held;
    @(posedge clk) disable iff (!rst_n) res_tvalid && !res_tready |=>
        !rst_n || (res_tvalid && $stable(
        res_tdata
    ) && $stable(
        res_tlast
    ));
  endproperty

  property write_response_held;
    @(posedge clk) disable iff (!rst_n) axil_bvalid && !axil_bready |=>
        !rst_n || (axil_bvalid && $stable(
        axil_bresp
    ));
  endproperty

  property read_data_held;
    @(posedge clk) disable iff (!rst_n) axil_rvalid && !axil_rready |=>
        !rst_n || (axil_rvalid && $stable(
        axil_rdata
    ) && $stable(
        axil_rresp
    ));
  endproperty

  assert property (quiet_in_reset)
  else check_error("a ready or valid output is high during reset");
  assert property (result_held)
  else check_error("result beat changed or dropped while stalled");
  assert property (write_response_held)
  else check_error("write response changed or dropped while stalled");
  assert property (read_data_held)
  else check_error("read data changed or dropped while stalled");

endmodule
