module sop_cfe_tb_top;
  import sop_cfe_pkg::*;
  import sop_cfe_tb_pkg::*;

  localparam realtime HALF_PERIOD = 1.5625ns;
  localparam int IDLE_LIMIT = CYCLE_BOUND + 1000;
  localparam longint MAX_CYCLES_DEFAULT = 50_000_000;
  localparam int ID_STRIDE = 1_000_000;
  localparam int VERBOSE_LIMIT = 20;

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

  logic                   re_tvalid;
  logic                   re_tready;
  logic [     WORD_W-1:0] re_tdata;
  logic                   re_tlast;

  logic                   jobout_tvalid;
  logic                   jobout_tready;
  logic [     WORD_W-1:0] jobout_tdata;

  logic                   llr_tvalid;
  logic                   llr_tready;
  logic [     WORD_W-1:0] llr_tdata;
  logic                   llr_tlast;

  logic                   irq;

  sop_cfe_top u_dut (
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
      .i_re_tvalid   (re_tvalid),
      .o_re_tready   (re_tready),
      .i_re_tdata    (re_tdata),
      .i_re_tlast    (re_tlast),
      .o_job_tvalid  (jobout_tvalid),
      .i_job_tready  (jobout_tready),
      .o_job_tdata   (jobout_tdata),
      .o_llr_tvalid  (llr_tvalid),
      .i_llr_tready  (llr_tready),
      .o_llr_tdata   (llr_tdata),
      .o_llr_tlast   (llr_tlast),
      .o_irq         (irq)
  );

  // clock and cycle count
  longint cycle;

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  initial cycle = 0;
  initial forever @(negedge clk) cycle++;

  // copies taken on the falling edge, low until the first sample
  logic rst_n_s = 1'b0;
  logic job_tvalid_s;
  logic job_tready_s;
  logic re_tvalid_s;
  logic re_tready_s;
  logic jobout_tvalid_s;
  logic jobout_tready_s;
  logic llr_tvalid_s;
  logic llr_tready_s;
  logic irq_s;

  initial
    forever begin
      @(negedge clk);
      rst_n_s = rst_n;
      job_tvalid_s = job_tvalid;
      job_tready_s = job_tready;
      re_tvalid_s = re_tvalid;
      re_tready_s = re_tready;
      jobout_tvalid_s = jobout_tvalid;
      jobout_tready_s = jobout_tready;
      llr_tvalid_s = llr_tvalid;
      llr_tready_s = llr_tready;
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

  sop_cfe_tb_re_source u_re (
      .i_clk   (clk),
      .i_cycle (cycle),
      .o_tvalid(re_tvalid),
      .i_tready(re_tready),
      .o_tdata (re_tdata),
      .o_tlast (re_tlast)
  );

  sop_cfe_tb_sink u_jobout_sink (
      .i_clk   (clk),
      .i_tvalid(jobout_tvalid),
      .o_tready(jobout_tready)
  );

  sop_cfe_tb_sink u_llr_sink (
      .i_clk   (clk),
      .i_tvalid(llr_tvalid),
      .o_tready(llr_tready)
  );

  sop_cfe_tb_scoreboard u_board (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cycle     (cycle),
      .i_job_tvalid(jobout_tvalid),
      .i_job_tready(jobout_tready),
      .i_job_tdata (jobout_tdata),
      .i_llr_tvalid(llr_tvalid),
      .i_llr_tready(llr_tready),
      .i_llr_tdata (llr_tdata),
      .i_llr_tlast (llr_tlast)
  );

  initial u_job.run();
  initial u_re.run();

  // test settings
  string test_name;
  int seed;
  longint max_cycles;

  // checks
  int checks_passed;
  int checks_failed;
  int shown;
  int board_errors_counted;
  int idle_count;
  bit outputs_ready;

  // the vector set in flight and the ids its beats and packets were pushed with
  vector_set run_vectors;
  int run_base;
  int run_count;

  // coverage
  int cover_al[AL_MAX+1];
  int cover_map[MAP_KINDS];
  int cover_antennas[3];
  int cover_err[ERR_KINDS+1];
  int cover_jobout_full;
  int cover_cand_full;

  function automatic void check(bit ok, string message);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (shown < VERBOSE_LIMIT) $display("[%0d] ERROR: %s", cycle, message);
      shown++;
    end
  endfunction

  function automatic void summary();
    // mismatches found by the scoreboard count as failed checks
    checks_failed += u_board.errors - board_errors_counted;
    board_errors_counted = u_board.errors;
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
  endfunction

  function automatic void fail_now(string message);
    shown = 0;
    check(1'b0, message);
    $display("ports: job %b%b re %b%b job-out %b%b llr %b%b", job_tvalid_s, job_tready_s,
             re_tvalid_s, re_tready_s, jobout_tvalid_s, jobout_tready_s, llr_tvalid_s,
             llr_tready_s);
    $display("job beats waiting %0d, RE packets waiting %0d (beat %0d of %0d on the port)",
             u_job.pending(), u_re.pending(), u_re.beats_sent, u_re.beats_total);
    $display("job-out %0d of %0d taken, packets %0d of %0d taken", u_board.jobout_taken,
             u_board.jobout.size(), u_board.packets_taken, u_board.packet_first.size());
    summary();
    $fatal(1, "%s failed", test_name);
  endfunction

  // watchdog, nothing may stand still for longer than a candidate may take
  function automatic bit work_left();
    return !u_board.done() || u_job.pending() != 0 || u_job.busy || u_re.pending() != 0 ||
        u_re.busy;
  endfunction

  initial begin : watchdog
    idle_count = 0;
    forever begin
      @(posedge clk);
      if ((job_tvalid_s && job_tready_s) || (re_tvalid_s && re_tready_s) ||
          (jobout_tvalid_s && jobout_tready_s) || (llr_tvalid_s && llr_tready_s)) begin
        idle_count = 0;
      end else if (rst_n_s && work_left() && !u_jobout_sink.stall && !u_llr_sink.stall &&
                   u_jobout_sink.allow != 0 && u_llr_sink.allow != 0 && u_re.allow != 0) begin
        idle_count++;
      end
      if (idle_count > IDLE_LIMIT) begin
        fail_now($sformatf("watchdog: no transfer on any stream for %0d cycles", idle_count));
      end
      if (cycle > max_cycles) fail_now("simulation cycle limit reached");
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
    check(u_axil.read_data_cycle == u_axil.read_accept_cycle + 1, $sformatf(
          "read of %02h: RVALID not in the cycle after the AR handshake", address));
  endtask

  task automatic reg_write(
      input logic [AXIL_ADDR_W-1:0] address, input logic [AXIL_DATA_W-1:0] data,
      input logic [1:0] expected_response = RESP_OKAY, input logic [3:0] strobe = 4'hF);
    logic [1:0] response;
    axil_write(address, data, strobe, 0, 0, response);
    check(response == expected_response, $sformatf(
          "write to %02h: response %b, expected %b", address, response, expected_response));
  endtask

  task automatic reg_read(input logic [AXIL_ADDR_W-1:0] address,
                          output logic [AXIL_DATA_W-1:0] data,
                          input logic [1:0] expected_response = RESP_OKAY);
    logic [1:0] response;
    axil_read(address, data, response);
    check(response == expected_response, $sformatf(
          "read of %02h: response %b, expected %b", address, response, expected_response));
  endtask

  task automatic reg_expect(input logic [AXIL_ADDR_W-1:0] address,
                            input logic [AXIL_DATA_W-1:0] expected, input string name,
                            input logic [AXIL_DATA_W-1:0] mask = '1);
    logic [AXIL_DATA_W-1:0] data;
    reg_read(address, data);
    check((data & mask) == (expected & mask), $sformatf(
          "%s reads %08h, expected %08h (mask %08h)", name, data, expected, mask));
  endtask

  // vectors
  function automatic vector_set load_vectors(string plusarg);
    string path;
    vector_set vectors;
    if (!$value$plusargs({plusarg, "=%s"}, path)) begin
      fail_now($sformatf("no +%s given", plusarg));
    end
    vectors = new(path);
    if (!vectors.read(1'b0)) fail_now($sformatf("vectors %s: %s", path, vectors.error));
    $display("read %0d candidates, %0d CORESETs from %s", vectors.candidates(),
             vectors.coreset_first_beat.size(), path);
    return vectors;
  endfunction

  // reserved descriptor bits are filled with noise when disguise is set
  function automatic logic [WORD_W-1:0] job_beat(vector_set vectors, int index, bit disguise);
    logic [WORD_W-1:0] mask;
    mask = reserved_mask(vectors.job_coreset[index], index % 2);
    if (!disguise) return vectors.job[index];
    return (vectors.job[index] & ~mask) | (random_word() & mask);
  endfunction

  function automatic void push_job(vector_set vectors, int index, bit disguise);
    u_job.push(run_base + index, job_beat(vectors, index, disguise));
  endfunction

  function automatic void push_packet(vector_set vectors, int packet);
    logic [WORD_W-1:0] beats[$];
    logic lasts[$];
    int first = vectors.re_packet_first[packet];
    for (int i = 0; i < vectors.re_packet_beats[packet]; i++) begin
      beats.push_back(vectors.re[first+i]);
      lasts.push_back(vectors.re_last[first+i]);
    end
    u_re.push(run_base + packet, beats, lasts);
  endfunction

  function automatic void start_run(vector_set vectors);
    run_count++;
    run_base = run_count * ID_STRIDE;
    run_vectors = vectors;
    u_board.load(vectors);
    u_re.noise_upper = !vectors.two_antennas() && u_re.gap_percent != 0;
  endfunction

  function automatic void push_all(vector_set vectors, bit disguise);
    start_run(vectors);
    foreach (vectors.job[i]) push_job(vectors, i, disguise);
    foreach (vectors.re_packet_first[p]) push_packet(vectors, p);
  endfunction

  function automatic longint job_accept(int index);
    return u_job.accept_cycle(run_base + index);
  endfunction

  function automatic longint re_last_beat(int coreset);
    return u_re.last_beat_cycle(run_base + coreset);
  endfunction

  task automatic configure(vector_set vectors, logic [AXIL_DATA_W-1:0] irq_enable);
    reg_write(REG_CTRL, AXIL_DATA_W'(vectors.regs["CTRL"]));
    reg_write(REG_GAIN, AXIL_DATA_W'(vectors.regs["GAIN"]));
    reg_write(REG_IRQ_ENABLE, irq_enable);
  endtask

  task automatic wait_done();
    while (work_left()) @(posedge clk);
    // outputs past the expected ones are caught here
    repeat (200) @(posedge clk);
  endtask

  // every candidate, its outputs and its cycle bound
  task automatic check_candidates(bit check_bound);
    vector_set vectors = run_vectors;
    int good = 0;
    int bounded = 0;
    longint worst = 0;
    check(u_board.done(), $sformatf(
          "%0d of %0d job-out descriptors and %0d of %0d packets seen",
          u_board.jobout_taken,
          u_board.jobout.size(),
          u_board.packets_taken,
          u_board.packet_first.size()
          ));
    for (int i = 0; i < vectors.candidates(); i++) begin
      bit good_one = i < u_board.jobout_taken && u_board.cand_good[i] &&
          (u_board.cand_packet[i] < u_board.packets_taken);
      if (good_one) begin
        int coreset = vectors.cand_coreset[i];
        int al = vectors.cand_al(i);
        good++;
        if (al != 0) cover_al[al]++;
        if (coreset >= 0 && al != 0) begin
          int first = vectors.coreset_first_beat[coreset];
          cover_map[map_kind(vectors.job[first], vectors.job[first+1])]++;
          if (vectors.job[first][DMRS_REF_BIT]) cover_map[MAP_KINDS-1]++;
        end
      end
      if (check_bound && good_one) begin
        check(u_board.order_kept(i), $sformatf(
              "candidate %0d: job-out descriptor at %0d, packet from %0d",
              i,
              u_board.jobout_cycle[i],
              u_board.packet_first_cycle[u_board.cand_packet[i]]
              ));
      end
      if (check_bound && good_one) begin
        int coreset = vectors.cand_coreset[i];
        longint start = job_accept(vectors.cand_first_beat[i] + 1);
        longint finish = u_board.finish_cycle(i);
        if (coreset >= 0 && re_last_beat(coreset) > start) start = re_last_beat(coreset);
        if (start < 0 || finish < 0) begin
          check(1'b0, $sformatf("candidate %0d has no start or finish cycle", i));
        end else begin
          if (finish - start > worst) worst = finish - start;
          check(finish - start <= longint'(CYCLE_BOUND), $sformatf(
                "candidate %0d took %0d cycles, over the bound %0d", i, finish - start, CYCLE_BOUND
                ));
          bounded++;
        end
      end
    end
    check(good == vectors.candidates(), $sformatf(
          "%0d of %0d candidates matched", good, vectors.candidates()));
    checks_passed += good;
    if (check_bound) begin
      $display("cycle bound checked on %0d candidates, worst %0d cycles (bound %0d)", bounded,
               worst, CYCLE_BOUND);
    end
  endtask

  // counters, interrupt and status against regs.txt
  task automatic check_registers(vector_set vectors);
    logic [AXIL_DATA_W-1:0] irq_status;
    logic [AXIL_DATA_W-1:0] irq_enable;
    logic [AXIL_DATA_W-1:0] data;
    reg_expect(REG_CNT_CORESETS, AXIL_DATA_W'(vectors.regs["CNT_CORESETS"]), "CNT_CORESETS");
    reg_expect(REG_CNT_CANDIDATES, AXIL_DATA_W'(vectors.regs["CNT_CANDIDATES"]), "CNT_CANDIDATES");
    for (int kind = 1; kind <= ERR_KINDS; kind++) begin
      string name = $sformatf("CNT_ERR_%0d", kind);
      reg_read(REG_CNT_ERR_BASE + AXIL_ADDR_W'(4 * (kind - 1)), data);
      check(data == AXIL_DATA_W'(vectors.regs[name]), $sformatf(
            "%s reads %0d, expected %0d", name, data, vectors.regs[name]));
      if (data == AXIL_DATA_W'(vectors.regs[name])) cover_err[kind] += int'(data);
    end
    reg_expect(REG_ERR_CAPTURE, AXIL_DATA_W'(vectors.regs["ERR_CAPTURE"]), "ERR_CAPTURE");
    reg_expect(REG_STATUS, 0, "STATUS when idle", STATUS_IDLE_MASK);
    reg_read(REG_IRQ_STATUS, irq_status);
    check(irq_status == AXIL_DATA_W'(vectors.regs["IRQ_STATUS"]), $sformatf(
          "IRQ_STATUS reads %08h, expected %08h", irq_status, vectors.regs["IRQ_STATUS"]));
    reg_read(REG_IRQ_ENABLE, irq_enable);
    @(posedge clk);
    @(negedge clk);
    check(irq == |(irq_status & irq_enable), $sformatf(
          "o_irq is %0b with IRQ_STATUS %08h and IRQ_ENABLE %08h", irq, irq_status, irq_enable));
    if (vectors.two_antennas()) cover_antennas[2] += vectors.coreset_first_beat.size();
    else cover_antennas[1] += vectors.coreset_first_beat.size();
  endtask

  // reset
  // Flush half a cycle after the reset edge, so that a transfer completed on
  // that edge is still counted and nothing popped on it survives the reset.
  task automatic assert_reset();
    rst_n <= 1'b0;
    @(negedge clk);
    u_job.flush();
    u_re.flush();
    u_board.clear();
    u_jobout_sink.allow = -1;
    u_llr_sink.allow = -1;
    u_jobout_sink.stall = 1'b0;
    u_llr_sink.stall = 1'b0;
    u_re.allow = -1;
  endtask

  task automatic reset_block(int cycles);
    assert_reset();
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // A vector set is pushed during reset so that its first job beat waits on the
  // port, and the block must take it and two register accesses in the first
  // cycle after reset.
  task automatic restart_with(vector_set vectors, int cycles);
    logic [1:0] write_response;
    logic [1:0] read_response;
    logic [AXIL_DATA_W-1:0] data;
    longint first_edge;
    repeat (cycles) @(posedge clk);
    push_all(vectors, 1'b0);
    @(posedge clk);
    rst_n <= 1'b1;
    first_edge = cycle + 1;
    fork
      axil_write(REG_CTRL, AXIL_DATA_W'(vectors.regs["CTRL"]), 4'hF, 0, 0, write_response);
      axil_read(REG_ID, data, read_response);
    join
    check(u_axil.write_accept_cycle == first_edge,
          "AW and W not accepted in the first cycle after reset");
    check(u_axil.read_accept_cycle == first_edge, "AR not accepted in the first cycle after reset");
    check(write_response == RESP_OKAY, "write after reset: bad response");
    check(read_response == RESP_OKAY && data == ID_VALUE, $sformatf(
          "ID after reset reads %08h, response %b", data, read_response));
    while (job_accept(0) < 0 && cycle < first_edge + 16) @(posedge clk);
    check(job_accept(0) == first_edge, "job port did not accept in the first cycle after reset");
    reg_write(REG_GAIN, AXIL_DATA_W'(vectors.regs["GAIN"]));
    reg_write(REG_IRQ_ENABLE, 32'h7F);
  endtask

  // tests
  task automatic test_stream(vector_set vectors, bit gaps, bit backpressure);
    if (gaps) begin
      u_job.gap_percent = 30;
      u_re.gap_percent  = 30;
    end
    if (gaps || backpressure) begin
      u_jobout_sink.vary_ready = 1'b1;
      u_llr_sink.vary_ready = 1'b1;
      u_jobout_sink.ready_percent = 70;
      u_llr_sink.ready_percent = 70;
    end
    outputs_ready = !(gaps || backpressure);
    configure(vectors, gaps ? 32'($urandom_range(127)) : 32'h7F);
    push_all(vectors, gaps);
    if (backpressure) begin
      fork
        stall_windows();
        poll_status();
      join
    end
    wait_done();
    u_jobout_sink.vary_ready = 1'b0;
    u_llr_sink.vary_ready = 1'b0;
    u_jobout_sink.ready_percent = 100;
    u_llr_sink.ready_percent = 100;
    check_candidates(outputs_ready);
    check_registers(vectors);
    if (gaps && vectors.re.size() > 1) begin
      check(u_re.gap_cycles != 0, "no RE gap inside a packet");
    end
    if ((gaps || backpressure) && run_vectors.llr.size() > run_vectors.packet_first.size()) begin
      check(u_board.llr_stall_mid_packet != 0, "no LLR backpressure inside a packet");
    end
    if (backpressure && vectors.candidates() > JOBOUT_DEPTH) begin
      check(cover_jobout_full != 0, "job-out queue never seen full");
    end
  endtask

  // The job-out port is stalled for long stretches while the LLR port keeps
  // going, so the job-out queue fills.
  // a stall must outlast four candidates' starts (up to about 900 cycles apart at AL 16)
  // for the job-out queue to fill
  task automatic stall_windows();
    while (!u_board.done()) begin
      repeat ($urandom_range(200, 2000)) @(posedge clk);
      u_jobout_sink.stall = 1'b1;
      repeat ($urandom_range(3000, 6000)) @(posedge clk);
      u_jobout_sink.stall = 1'b0;
    end
  endtask

  /* verilator lint_off UNUSEDSIGNAL */
  task automatic poll_status();
    logic [AXIL_DATA_W-1:0] status;
    while (!u_board.done()) begin
      reg_read(REG_STATUS, status);
      if (int'(status[STATUS_JOBOUT_LSB+:3]) == JOBOUT_DEPTH) cover_jobout_full++;
      if (int'(status[STATUS_CAND_LSB+:5]) == CAND_DEPTH) cover_cand_full++;
      repeat ($urandom_range(5, 40)) @(posedge clk);
    end
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic test_reset(vector_set vectors);
    assert_reset();
    restart_with(vectors, 4);
    reg_expect(REG_GAIN, AXIL_DATA_W'(vectors.regs["GAIN"]), "GAIN after its write");
    outputs_ready = 1'b1;
    wait_done();
    check_candidates(1'b1);
    check_registers(vectors);
  endtask

  task automatic test_reset_load(vector_set first, vector_set second);
    int waited = 0;
    outputs_ready = 1'b1;
    configure(first, 32'h7F);
    u_re.gap_percent = 10;
    push_all(first, 1'b0);
    while (!(u_re.busy && u_re.beats_sent >= 1 && u_re.beats_sent < u_re.beats_total - 1)) begin
      @(posedge clk);
      waited++;
      if (waited > IDLE_LIMIT) fail_now("no RE packet in progress to cut");
    end
    repeat ($urandom_range(u_re.beats_total - u_re.beats_sent - 2)) @(posedge clk);
    check(u_re.busy && u_re.beats_sent < u_re.beats_total, "reset missed the RE packet");
    $display("[%0d] reset after beat %0d of %0d of RE packet %0d", cycle, u_re.beats_sent,
             u_re.beats_total, u_re.id - run_base);
    u_re.gap_percent = 0;
    assert_reset();
    restart_with(second, $urandom_range(1, 6));
    wait_done();
    check_candidates(1'b1);
    check_registers(second);
  endtask

  task automatic test_reset_output(vector_set first, vector_set second);
    int waited = 0;
    int cut;
    outputs_ready = 1'b1;
    if (first.packet_first.size() == 0) fail_now("reset_output needs a candidate with soft bits");
    cut = $urandom_range(1, first.packet_beats[0] - 1);
    u_llr_sink.allow = cut;
    configure(first, 32'h7F);
    push_all(first, 1'b0);
    while (!(u_board.beat_in_packet == cut && llr_tvalid_s)) begin
      @(posedge clk);
      waited++;
      if (waited > 2 * IDLE_LIMIT) fail_now("no soft-bit packet in progress to cut");
    end
    repeat ($urandom_range(0, 3)) @(posedge clk);
    $display("[%0d] reset after beat %0d of %0d of the first packet", cycle, cut,
             first.packet_beats[0]);
    assert_reset();
    restart_with(second, $urandom_range(1, 6));
    wait_done();
    check_candidates(1'b1);
    check_registers(second);
  endtask

  // each CORESET runs alone, cut by a one-cycle reset at every third delay from
  // the edge that takes its last RE beat to the edge that samples the reset. the
  // phase turns per CORESET, so every three CORESETs cover each delay once.
  localparam int CUT_LATEST = 200;
  localparam int CUT_STEP = 3;

  task automatic test_reset_candidates(vector_set vectors);
    int cuts = 0;
    outputs_ready = 1'b1;
    foreach (vectors.coreset_first_beat[coreset]) begin
      vector_set part = vectors.coreset_part(coreset);
      int first = vectors.coreset_first_beat[coreset];
      int duration = coreset_duration(vectors.job[first]);
      string mapping = MAP_KIND_NAME[map_kind(vectors.job[first], vectors.job[first+1])];
      if (part.error != "") fail_now(part.error);
      $display("CORESET %0d: DURATION %0d, %s, %0d candidates", coreset, duration, mapping,
               part.candidates());
      for (int delay = 1 + coreset % CUT_STEP; delay <= CUT_LATEST; delay += CUT_STEP) begin
        assert_reset();
        restart_with(part, 0);
        while (re_last_beat(0) < 0 || cycle < re_last_beat(0) + longint'(delay) - 1) @(posedge clk);
        $display("[%0d] reset, delay %0d from the last RE beat of CORESET %0d", cycle + 1, delay,
                 coreset);
        cuts++;
      end

      // the whole set after the last cut
      assert_reset();
      restart_with(vectors, 0);
      wait_done();
      check_candidates(1'b1);
      check_registers(vectors);
    end
    $display("%0d resets after a CORESET's last RE beat", cuts);
  endtask

  // candidates are held back until their CORESET has loaded
  task automatic push_loaded(vector_set vectors);
    start_run(vectors);
    foreach (vectors.re_packet_first[p]) push_packet(vectors, p);
    for (int i = 0; i < vectors.job.size(); i += 2) begin
      if (!vectors.job_coreset[i]) begin
        int coreset = vectors.cand_coreset[vectors.job_item[i]];
        if (coreset >= 0) while (re_last_beat(coreset) < 0) @(posedge clk);
      end
      push_job(vectors, i, 1'b0);
      push_job(vectors, i + 1, 1'b0);
    end
  endtask

  task automatic print_figure(string name, longint value, int target, string what);
    $display("%s: %0d cycles (target %0d)", name, value, target);
    check(value >= 0 && value <= longint'(target), $sformatf(
          "%s %0d cycles over the target %0d", name, value, target));
    if (what != "") $display("%s measured %s", name, what);
  endtask

  task automatic test_perf(vector_set vectors, string figure);
    int candidates = vectors.candidates();
    int al = vectors.cand_al(0);
    longint first_descriptor;
    longint last_beat;
    outputs_ready = 1'b1;
    configure(vectors, 32'h7F);

    case (figure)
      "f1", "f2": begin
        int needed_count = (figure == "f1") ? F1_CANDIDATES : F2_CANDIDATES;
        int needed_al = (figure == "f2") ? 1 : AL_MAX;
        int target = (figure == "f1") ? F1_TARGET : F2_TARGET;
        bit same_al = 1'b1;
        for (int i = 0; i < candidates; i++) if (vectors.cand_al(i) != al) same_al = 1'b0;
        check(
            candidates == needed_count && same_al && al == needed_al &&
                  vectors.coreset_first_beat.size() == 1,
            $sformatf(
            "%s needs one CORESET and %0d candidates of AL %0d", figure, needed_count, needed_al));
        push_loaded(vectors);
        wait_done();
        first_descriptor = job_accept(vectors.cand_first_beat[0]);
        last_beat = u_board.packet_last_cycle.size() != 0 ? u_board.packet_last_cycle[$] : -1;
        print_figure(figure.toupper(), last_beat - first_descriptor + 1, target,
                     "from the first candidate descriptor beat to the last soft-bit beat");
      end
      "f3", "f4": begin
        int measured = 0;
        start_run(vectors);
        for (int coreset = -1; coreset < int'(vectors.coreset_first_beat.size()); coreset++) begin
          push_group(vectors, coreset, figure == "f4");
          while (!group_done(vectors, coreset)) @(posedge clk);
          repeat (16) @(posedge clk);
          for (int i = 0; i < candidates; i++) begin
            int packet = u_board.cand_packet[i];
            if (vectors.cand_coreset[i] != coreset || packet < 0 || coreset < 0) continue;
            if (figure == "f3") begin
              print_figure("F3", u_board.packet_last_cycle[packet] - job_accept(
                           vectors.cand_first_beat[i]) + 1, F3_TARGET, $sformatf(
                           "for AL %0d on %0d symbols, descriptor to last soft-bit beat",
                           vectors.cand_al(
                               i
                           ),
                           coreset_duration(
                               vectors.job[vectors.coreset_first_beat[coreset]]
                           )
                           ));
            end else if (measured == 0 || vectors.cand_coreset[i-1] != coreset) begin
              print_figure("F4", u_board.packet_first_cycle[packet] - re_last_beat(coreset),
                           F4_TARGET, "from the last RE beat to the first soft-bit beat");
            end
            measured++;
          end
        end
        wait_done();
        check(measured != 0, $sformatf("%s measured no candidate", figure));
      end
      "f5": begin
        int stalls = 0;
        push_all(vectors, 1'b0);
        wait_done();
        for (int p = 0; p < vectors.re_packet_first.size() && p < BUFFERS; p++) begin
          print_figure("F5", re_setup(vectors, p), F5_SETUP_TARGET, $sformatf(
                       "for packet %0d from the later of its CORESET descriptor and the previous TLAST to its first beat",
                       p
                       ));
          stalls += u_re.stall_count(run_base + p);
        end
        $display("F5 stalls: %0d cycles of o_re_tready low inside a packet (target 0)", stalls);
        check(stalls == 0, $sformatf("%0d stall cycles inside the RE packets", stalls));
      end
      default: fail_now($sformatf("unknown figure %s", figure));
    endcase
    check_candidates(1'b1);
    check_registers(vectors);
  endtask

  // every candidate bound to this CORESET or an earlier one has sent its last beat
  function automatic bit group_done(vector_set vectors, int coreset);
    if (u_job.pending() != 0 || u_job.busy || u_re.pending() != 0 || u_re.busy) return 1'b0;
    for (int i = 0; i < vectors.candidates(); i++) begin
      int packet = u_board.cand_packet[i];
      if (vectors.cand_coreset[i] > coreset || packet < 0) continue;
      if (u_board.packet_last_cycle[packet] < 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // One CORESET with its candidates on an idle block. For F3 the candidates
  // wait for the packet's TLAST, and for F4 the packet waits for the candidates.
  task automatic push_group(vector_set vectors, int coreset, bit packet_last);
    int first = (coreset < 0) ? 0 : vectors.coreset_first_beat[coreset];
    int next = vectors.job.size();
    if (coreset + 1 < vectors.coreset_first_beat.size()) begin
      next = vectors.coreset_first_beat[coreset+1];
    end
    if (coreset < 0) begin
      for (int i = 0; i < next; i++) push_job(vectors, i, 1'b0);
      return;
    end
    push_job(vectors, first, 1'b0);
    push_job(vectors, first + 1, 1'b0);
    if (!packet_last) begin
      push_packet(vectors, coreset);
      while (re_last_beat(coreset) < 0) @(posedge clk);
    end
    for (int i = first + 2; i < next; i++) push_job(vectors, i, 1'b0);
    if (packet_last) begin
      while (job_accept(next - 1) < 0) @(posedge clk);
      push_packet(vectors, coreset);
    end
  endtask

  function automatic longint re_setup(vector_set vectors, int packet);
    longint start = job_accept(vectors.coreset_first_beat[packet] + 1);
    longint first_beat = u_re.first_beat_cycle(run_base + packet);
    if (packet > 0 && re_last_beat(packet - 1) > start) start = re_last_beat(packet - 1);
    if (start < 0 || first_beat < 0) return -1;
    return first_beat - start;
  endfunction

  // register access rules
  int extra_id;

  task automatic push_extra(logic [WORD_W-1:0] beat);
    u_job.push(extra_id, beat);
    extra_id++;
  endtask

  task automatic wait_job_accept(int id);
    int waited = 0;
    while (u_job.accept_cycle(
        id
    ) < 0) begin
      @(posedge clk);
      waited++;
      if (waited > IDLE_LIMIT) fail_now($sformatf("job beat %0d never accepted", id));
    end
  endtask

  task automatic wait_board_done();
    int waited = 0;
    while (!u_board.done() || u_job.pending() != 0 || u_job.busy) begin
      @(posedge clk);
      waited++;
      if (waited > 2 * IDLE_LIMIT) fail_now("extra candidate never finished");
    end
    repeat (8) @(posedge clk);
  endtask

  // the last candidate with soft bits of the last CORESET, whose buffer is still held
  function automatic int repeat_candidate(vector_set vectors);
    int last = vectors.coreset_first_beat.size() - 1;
    for (int i = vectors.candidates() - 1; i >= 0; i--) begin
      if (vectors.cand_coreset[i] == last && vectors.cand_packet[i] >= 0) return i;
    end
    return -1;
  endfunction

  // The candidate runs again with its last soft-bit beat held back, and the
  // write is placed so that both are taken at the same edge.
  task automatic finish_with_write(int cand, logic [AXIL_ADDR_W-1:0] address,
                                   logic [AXIL_DATA_W-1:0] data, string name);
    vector_set vectors = run_vectors;
    int packet = vectors.cand_packet[cand];
    int first = vectors.packet_first[packet];
    int beats = vectors.packet_beats[packet];
    int waited = 0;
    logic [WORD_W-1:0] words[$];
    logic lasts[$];
    logic [1:0] response;
    for (int b = 0; b < beats; b++) begin
      words.push_back(vectors.llr[first+b]);
      lasts.push_back(vectors.llr_last[first+b]);
    end
    u_board.expect_candidate(vectors.jobout[cand], words, lasts);
    u_llr_sink.allow = beats - 1;
    push_extra(vectors.job[vectors.cand_first_beat[cand]]);
    push_extra(vectors.job[vectors.cand_first_beat[cand]+1]);
    do begin
      @(negedge clk);
      waited++;
      if (waited > 2 * IDLE_LIMIT)
        fail_now($sformatf("%s: last soft-bit beat never offered", name));
    end while (!(u_board.beat_in_packet == beats - 1 && llr_tvalid));
    u_llr_sink.allow = 1;
    @(negedge clk);
    axil_write(address, data, 4'hF, 0, 0, response);
    wait_board_done();
    u_llr_sink.allow = -1;
    check(response == RESP_OKAY, $sformatf("%s: write response %b", name, response));
    check(u_axil.write_accept_cycle == u_board.packet_last_cycle[$], $sformatf(
          "%s: write taken at %0d and last beat at %0d, not in one cycle",
          name,
          u_axil.write_accept_cycle,
          u_board.packet_last_cycle[$]
          ));
  endtask

  // A CORESET descriptor's second beat and another event are taken at the same
  // edge. Both sources see their push at the next edge and offer at the one after.
  // an error is recorded a fixed time after its event, and a write takes effect in the
  // cycle after its transfer (specification, Registers), so the event that meets a bad
  // CORESET descriptor's error in one cycle comes later than the descriptor
  localparam longint CORESET_ERR_DELAY = 13;
  localparam longint LENGTH_ERR_DELAY = 7;

  task automatic coreset_with_event(logic [WORD_W-1:0] beat1, bit with_write,
                                    logic [AXIL_DATA_W-1:0] data, bit with_re, string name);
    int id = extra_id;
    logic [1:0] response;
    @(negedge clk);
    push_extra(beat1);
    fork
      if (with_re) begin
        repeat (int'(CORESET_ERR_DELAY - LENGTH_ERR_DELAY)) @(negedge clk);
        u_re.allow = 1;
      end
      if (with_write) begin
        repeat (int'(CORESET_ERR_DELAY)) @(negedge clk);
        axil_write(REG_ERR_CAPTURE, data, 4'hF, 0, 0, response);
      end
    join
    wait_job_accept(id);
    if (with_write) begin
      check(response == RESP_OKAY, $sformatf("%s: write response %b", name, response));
      check(u_axil.write_accept_cycle == u_job.accept_cycle(id) + CORESET_ERR_DELAY - 1, $sformatf(
            "%s: write at %0d and descriptor at %0d, not in one cycle",
            name,
            u_axil.write_accept_cycle,
            u_job.accept_cycle(
                id
            )
            ));
    end
    if (with_re) begin
      while (u_re.busy || u_re.pending() != 0) @(posedge clk);
      check(u_re.last_beat_cycle(run_base + ID_STRIDE / 2) == u_job.accept_cycle(id
            ) + CORESET_ERR_DELAY - LENGTH_ERR_DELAY, $sformatf(
            "%s: TLAST at %0d and descriptor at %0d, not in one cycle",
            name,
            u_re.last_beat_cycle(
                run_base + ID_STRIDE / 2
            ),
            u_job.accept_cycle(
                id
            )
            ));
      u_re.allow = -1;
    end
  endtask

  function automatic void push_re_tail(int id, int beats);
    logic [WORD_W-1:0] words[$];
    logic lasts[$];
    for (int b = 0; b < beats; b++) begin
      words.push_back(random_word());
      lasts.push_back(b == beats - 1);
    end
    u_re.push(id, words, lasts);
  endfunction

  task automatic same_cycle_rules(vector_set vectors);
    int cand = repeat_candidate(vectors);
    int coresets = vectors.coreset_first_beat.size();
    int last = vectors.coreset_first_beat[coresets-1];
    logic [WORD_W-1:0] bad_coreset;
    logic [WORD_W-1:0] bad_al[2];
    logic [WORD_W-1:0] bad_al_out;
    logic [AXIL_DATA_W-1:0] two_ant = AXIL_DATA_W'(vectors.regs["CTRL"]) & 32'h2;
    logic [AXIL_DATA_W-1:0] expected_capture;
    int id;
    if (cand < 0) begin
      check(1'b0, "simultaneous requests need a candidate with soft bits in the last CORESET");
      return;
    end
    extra_id = run_base + ID_STRIDE / 2;

    // W1C of DONE and a candidate finishing
    finish_with_write(cand, REG_IRQ_STATUS, 32'h1, "DONE clear with a finish");
    reg_expect(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS.DONE after a clear in its set cycle", 32'h1);

    // CNT_CLEAR and an increment
    finish_with_write(cand, REG_CTRL, two_ant | (32'h1 << CTRL_CNT_CLEAR),
                      "CNT_CLEAR with a finish");
    reg_expect(REG_CNT_CANDIDATES, 1, "CNT_CANDIDATES after a clear in its increment cycle");
    reg_expect(REG_CNT_CORESETS, 0, "CNT_CORESETS after CNT_CLEAR");
    reg_expect(REG_CTRL, two_ant, "CTRL after CNT_CLEAR");

    // an error to hold ERR_CAPTURE, a candidate of AL 3
    bad_al[0] = vectors.job[vectors.cand_first_beat[cand]];
    bad_al[1] = vectors.job[vectors.cand_first_beat[cand]+1];
    bad_al[0][AL_LSB+:AL_W] = 5'd3;
    bad_al_out = '0;
    bad_al_out[OUT_K_LSB+:K_W] = bad_al[1][K_LSB+:K_W];
    bad_al_out[OUT_RNTI_LSB+:RNTI_W] = bad_al[1][RNTI_LSB+:RNTI_W];
    bad_al_out[OUT_TAG_LSB+:TAG_W] = bad_al[0][TAG_LSB+:TAG_W];
    begin
      logic [WORD_W-1:0] none[$];
      logic none_last[$];
      u_board.expect_candidate(bad_al_out, none, none_last);
    end
    reg_write(REG_ERR_CAPTURE, 32'h8000_0000);
    push_extra(bad_al[0]);
    push_extra(bad_al[1]);
    wait_board_done();
    expected_capture = {1'b1, 12'b0, 3'(ERR_CAND_AL), bad_al[0][TAG_LSB+:TAG_W]};
    reg_expect(REG_ERR_CAPTURE, expected_capture, "ERR_CAPTURE after a bad AL");

    // clear of ERR_CAPTURE.VALID and a bad CORESET descriptor
    bad_coreset = '0;
    bad_coreset[KIND_BIT] = 1'b1;
    bad_coreset[DURATION_LSB+:DURATION_W] = 2'd1;
    id = extra_id;
    push_extra(bad_coreset);
    wait_job_accept(id);
    coreset_with_event('0, 1'b1, 32'h8000_0000, 1'b0, "ERR_CAPTURE clear with an error");
    push_re_tail(run_base + ID_STRIDE / 2 + 1, 1);
    while (u_re.busy || u_re.pending() != 0) @(posedge clk);
    expected_capture = {1'b1, 12'b0, 3'(ERR_CORESET_DESC), 16'(coresets)};
    reg_expect(REG_ERR_CAPTURE, expected_capture, "ERR_CAPTURE after a clear in its error cycle");

    // a length error and a bad CORESET descriptor
    reg_write(REG_ERR_CAPTURE, 32'h8000_0000);
    id = extra_id;
    push_extra(vectors.job[last]);
    push_extra(vectors.job[last+1]);
    push_extra(bad_coreset);
    wait_job_accept(id + 2);
    u_re.allow = 1;
    push_re_tail(run_base + ID_STRIDE / 2, 2);
    while (u_re.beats_sent < 1 || u_re.pending() != 0) @(posedge clk);
    coreset_with_event('0, 1'b0, '0, 1'b1, "two errors");
    push_re_tail(run_base + ID_STRIDE / 2 + 2, 1);
    while (u_re.busy || u_re.pending() != 0) @(posedge clk);
    repeat (8) @(posedge clk);
    expected_capture = {1'b1, 12'b0, 3'(ERR_CORESET_DESC), 16'(coresets + 2)};
    reg_expect(REG_ERR_CAPTURE, expected_capture, "ERR_CAPTURE after two errors in one cycle");
    reg_expect(REG_CNT_CORESETS, 3, "CNT_CORESETS after the extra CORESETs");
    reg_expect(REG_CNT_CANDIDATES, 2, "CNT_CANDIDATES after the extra candidates");
    reg_expect(REG_CNT_ERR_BASE, 2, "CNT_ERR_1 after the extra CORESETs");
    reg_expect(REG_CNT_ERR_BASE + 8'h04, 1, "CNT_ERR_2 after the length error");
    reg_expect(REG_CNT_ERR_BASE + 8'h10, 1, "CNT_ERR_5 after the bad AL");
    check(u_board.done() && u_board.errors == board_errors_counted,
          "outputs of the extra candidates");
  endtask

  task automatic test_regs(vector_set vectors);
    logic [AXIL_ADDR_W-1:0] read_only[11] = '{
        REG_ID,
        REG_VERSION,
        REG_STATUS,
        REG_CNT_CORESETS,
        REG_CNT_CANDIDATES,
        REG_CNT_ERR_BASE,
        REG_CNT_ERR_BASE + 8'h04,
        REG_CNT_ERR_BASE + 8'h08,
        REG_CNT_ERR_BASE + 8'h0C,
        REG_CNT_ERR_BASE + 8'h10,
        REG_CNT_ERR_BASE + 8'h14
    };
    logic [AXIL_DATA_W-1:0] read_only_value[11] = '{
        ID_VALUE,
        VERSION_VALUE,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        0
    };
    logic [AXIL_ADDR_W-1:0] unmapped[5] = '{8'h40, 8'h44, 8'h7C, 8'h80, 8'hFC};
    logic [AXIL_DATA_W-1:0] data;
    logic [AXIL_DATA_W-1:0] irq_status;
    logic [1:0] write_response;
    logic [1:0] read_response;

    // reset values
    foreach (read_only[i]) reg_expect(read_only[i], read_only_value[i], "reset value");
    reg_expect(REG_CTRL, CTRL_RESET, "CTRL reset value");
    reg_expect(REG_GAIN, GAIN_RESET_VALUE, "GAIN reset value");
    reg_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS reset value");
    reg_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE reset value");
    reg_expect(REG_ERR_CAPTURE, 0, "ERR_CAPTURE reset value");
    check(!irq_s, "o_irq high after reset");

    // read-write fields
    reg_write(REG_CTRL, 32'h0);
    reg_expect(REG_CTRL, 32'h0, "CTRL after writing 0", 32'h3);
    reg_write(REG_CTRL, 32'hFFFF_FFFF);
    reg_expect(REG_CTRL, 32'h2, "CTRL after writing ones, CNT_CLEAR reads 0", 32'h3);
    reg_write(REG_GAIN, 32'hFFFF_1234);
    reg_expect(REG_GAIN, 32'h1234, "GAIN after a write", 32'hFFFF);
    reg_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    reg_expect(REG_IRQ_ENABLE, 32'h7F, "IRQ_ENABLE after writing ones", 32'h7F);

    // byte strobes
    reg_write(REG_GAIN, 32'h0000_ABCD, RESP_OKAY, 4'b0001);
    reg_expect(REG_GAIN, 32'h12CD, "GAIN after a write of byte 0", 32'hFFFF);
    reg_write(REG_GAIN, 32'h0000_5600, RESP_OKAY, 4'b0010);
    reg_expect(REG_GAIN, 32'h56CD, "GAIN after a write of byte 1", 32'hFFFF);
    reg_write(REG_GAIN, 32'h0000_0000, RESP_OKAY, 4'b0000);
    reg_expect(REG_GAIN, 32'h56CD, "GAIN after a write without strobes", 32'hFFFF);
    reg_write(REG_GAIN, 32'h0000_0000, RESP_OKAY, 4'b1100);
    reg_expect(REG_GAIN, 32'h56CD, "GAIN after a write of bytes 2 and 3", 32'hFFFF);

    // read-only registers ignore writes
    foreach (read_only[i]) begin
      reg_write(read_only[i], 32'hFFFF_FFFF);
      reg_expect(read_only[i], read_only_value[i], "read-only register after a write");
    end
    reg_write(REG_ERR_CAPTURE, 32'h7FFF_FFFF);
    reg_expect(REG_ERR_CAPTURE, 0, "ERR_CAPTURE after a write of its read-only fields");
    reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    reg_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after a W1C write while clear");

    // unmapped offsets
    foreach (unmapped[i]) begin
      reg_read(unmapped[i], data, RESP_SLVERR);
      check(data == 0, $sformatf("unmapped %02h reads %08h", unmapped[i], data));
      reg_write(unmapped[i], 32'hFFFF_FFFF, RESP_SLVERR);
    end
    reg_expect(REG_CTRL, 32'h2, "CTRL after unmapped writes", 32'h3);
    reg_expect(REG_GAIN, 32'h56CD, "GAIN after unmapped writes", 32'hFFFF);
    reg_expect(REG_IRQ_ENABLE, 32'h7F, "IRQ_ENABLE after unmapped writes", 32'h7F);

    // address and data apart, the write lands once both are taken
    axil_write(REG_GAIN, 32'h0000_0101, 4'hF, 6, 0, write_response);
    check(write_response == RESP_OKAY, "write with the address late");
    reg_expect(REG_GAIN, 32'h0101, "GAIN after a write with the address late", 32'hFFFF);
    fork
      axil_write(REG_GAIN, 32'h0000_0202, 4'hF, 0, 8, write_response);
      begin
        repeat (2) @(posedge clk);
        axil_read(REG_GAIN, data, read_response);
      end
    join
    check(write_response == RESP_OKAY && read_response == RESP_OKAY, "write with the data late");
    check(u_axil.read_accept_cycle >= u_axil.write_accept_cycle || data[15:0] == 16'h0101,
          $sformatf("GAIN reads %08h before the write's data was taken", data));
    reg_expect(REG_GAIN, 32'h0202, "GAIN after a write with the data late", 32'hFFFF);

    // read and write of one register in one cycle
    fork
      axil_write(REG_GAIN, 32'h0000_0303, 4'hF, 0, 0, write_response);
      axil_read(REG_GAIN, data, read_response);
    join
    check(u_axil.write_accept_cycle == u_axil.read_accept_cycle, $sformatf(
          "read at %0d and write at %0d, not in one cycle",
          u_axil.read_accept_cycle,
          u_axil.write_accept_cycle
          ));
    check(data[15:0] == 16'h0202, $sformatf("GAIN read with its write returns %08h", data));
    reg_expect(REG_GAIN, 32'h0303, "GAIN after a write with a read", 32'hFFFF);

    // the stream, then its counters
    outputs_ready = 1'b1;
    configure(vectors, 32'h0);
    push_all(vectors, 1'b0);
    wait_done();
    check_candidates(1'b1);
    check_registers(vectors);

    // interrupt and W1C
    irq_status = AXIL_DATA_W'(vectors.regs["IRQ_STATUS"]);
    check(irq_status[IRQ_DONE], "IRQ_STATUS.DONE not expected after the stream");
    check(!irq_s, "o_irq high with IRQ_ENABLE clear");
    reg_write(REG_IRQ_ENABLE, irq_status);
    repeat (2) @(negedge clk);
    check(irq == (irq_status != 0), "o_irq does not follow IRQ_ENABLE");
    reg_write(REG_IRQ_STATUS, 32'h0);
    reg_expect(REG_IRQ_STATUS, irq_status, "IRQ_STATUS after a write of zeros");
    reg_write(REG_IRQ_STATUS, 32'h1);
    reg_expect(REG_IRQ_STATUS, irq_status & ~32'h1, "IRQ_STATUS after a W1C of DONE");
    reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after a W1C of every bit");
    repeat (2) @(negedge clk);
    check(!irq, "o_irq high with IRQ_STATUS clear");
    reg_write(REG_IRQ_ENABLE, 32'h7F);

    // ERR_CAPTURE keeps its fields until VALID is cleared
    data = AXIL_DATA_W'(vectors.regs["ERR_CAPTURE"]);
    reg_write(REG_ERR_CAPTURE, 32'h7FFF_FFFF);
    reg_expect(REG_ERR_CAPTURE, data, "ERR_CAPTURE after a write without VALID");
    reg_write(REG_ERR_CAPTURE, 32'h8000_0000);
    reg_expect(REG_ERR_CAPTURE, 32'h0, "ERR_CAPTURE.VALID after its W1C",
               32'h1 << ERR_CAPTURE_VALID);

    same_cycle_rules(vectors);
  endtask

  task automatic print_cover();
    $display("cover AL: 1 %0d, 2 %0d, 4 %0d, 8 %0d, 16 %0d", cover_al[1], cover_al[2], cover_al[4],
             cover_al[8], cover_al[16]);
    for (int kind = 0; kind < MAP_KINDS; kind++) begin
      $display("cover mapping %s: %0d", MAP_KIND_NAME[kind], cover_map[kind]);
    end
    $display("cover antennas: one %0d, two %0d CORESETs", cover_antennas[1], cover_antennas[2]);
    $display("cover errors: %0d %0d %0d %0d %0d %0d", cover_err[1], cover_err[2], cover_err[3],
             cover_err[4], cover_err[5], cover_err[6]);
    $display("cover saturated soft bits: %0d", u_board.saturated);
    $display("cover RE gaps inside a packet: %0d", u_re.gap_cycles);
    $display("cover LLR stalls inside a packet: %0d", u_board.llr_stall_mid_packet);
    $display("cover job-out queue seen full: %0d", cover_jobout_full);
    $display("cover candidate queue seen full: %0d", cover_cand_full);
  endtask

  initial begin : main
    vector_set first;
    vector_set second;
    rst_n = 1'b0;
    checks_passed = 0;
    checks_failed = 0;
    shown = 0;
    board_errors_counted = 0;
    run_count = 0;
    run_base = 0;
    outputs_ready = 1'b0;
    cover_jobout_full = 0;
    cover_cand_full = 0;
    foreach (cover_al[i]) cover_al[i] = 0;
    foreach (cover_map[i]) cover_map[i] = 0;
    foreach (cover_antennas[i]) cover_antennas[i] = 0;
    foreach (cover_err[i]) cover_err[i] = 0;

    if (!$value$plusargs("TEST=%s", test_name)) fail_now("no +TEST given");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = MAX_CYCLES_DEFAULT;
    void'($urandom(seed));
    $display("test %s, seed %0d", test_name, seed);
    first = load_vectors("VECTORS");
    if (test_name inside {"reset_load", "reset_output"}) second = load_vectors("VECTORS2");

    reset_block(4);
    case (test_name)
      "plain": test_stream(first, 1'b0, 1'b0);
      "gaps": test_stream(first, 1'b1, 1'b0);
      "backpressure": test_stream(first, 1'b0, 1'b1);
      "regs": test_regs(first);
      "reset": test_reset(first);
      "reset_load": test_reset_load(first, second);
      "reset_output": test_reset_output(first, second);
      "reset_candidates": test_reset_candidates(first);
      "f1", "f2", "f3", "f4", "f5": test_perf(first, test_name);
      default: fail_now($sformatf("unknown test %s", test_name));
    endcase
    print_cover();
    summary();
    if (checks_failed != 0) $fatal(1, "%s failed", test_name);
    $finish;
  end

  // port rules
  property quiet_in_reset;
    @(posedge clk) !rst_n |-> !(axil_awready || axil_wready || axil_arready || axil_bvalid ||
                               axil_rvalid || job_tready || re_tready || jobout_tvalid ||
                               llr_tvalid);
  endproperty

  property jobout_held;
    @(posedge clk) disable iff (!rst_n) jobout_tvalid && !jobout_tready |=>
        !rst_n || (jobout_tvalid && $stable(
        jobout_tdata
    ));
  endproperty

  property llr_held;
    @(posedge clk) disable iff (!rst_n) llr_tvalid && !llr_tready |=>
        !rst_n || (llr_tvalid && $stable(
        llr_tdata
    ) && $stable(
        llr_tlast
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
  else check(1'b0, "a ready or valid output is high during reset");
  assert property (jobout_held)
  else check(1'b0, "job-out descriptor changed or dropped while stalled");
  assert property (llr_held)
  else check(1'b0, "soft-bit beat changed or dropped while stalled");
  assert property (write_response_held)
  else check(1'b0, "write response changed or dropped while stalled");
  assert property (read_data_held)
  else check(1'b0, "read data changed or dropped while stalled");

endmodule
