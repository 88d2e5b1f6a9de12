module tb_ldpc_host;
  import sop_ldpc_pkg::*;

  // The lint follows no class member set or read through a handle, the clocked stand-in
  // block keeps its model state in blocking variables, and every check widens its field
  // to 64 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off WIDTHEXPAND */

  localparam int HARQ_WORDS = 8192;
  localparam int ROWS = 8;
  localparam int FIELDS = 7 + 11 + 3 * ROWS + 15;
  localparam int PHASE_TIMEOUT = 400000;
  localparam int IDLE_ENTRY_LIMIT = 200;
  localparam int OUT_BUFFERS = 2;

  localparam logic [7:0] REG_ID = 8'h00;
  localparam logic [7:0] REG_VERSION = 8'h04;
  localparam logic [7:0] REG_CTRL = 8'h08;
  localparam logic [7:0] REG_STATUS = 8'h0C;
  localparam logic [7:0] REG_IRQ_STATUS = 8'h10;
  localparam logic [7:0] REG_IRQ_ENABLE = 8'h14;
  localparam logic [7:0] REG_CNT_RESULTS = 8'h18;
  localparam logic [7:0] REG_CNT_PASS = 8'h1C;
  localparam logic [7:0] REG_CNT_FAIL = 8'h20;
  localparam logic [7:0] REG_CNT_ERROR = 8'h24;
  localparam logic [7:0] REG_CNT_ITERATIONS = 8'h28;
  localparam logic [7:0] REG_ERR_CAPTURE = 8'h2C;
  localparam logic [7:0] REG_HARQ_WORDS = 8'h30;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  localparam int NO_CHECK = 0;
  localparam int MUST_WAIT = 1;
  localparam int NO_WAIT = 2;

  localparam int KIND_PACKET = 0;
  localparam int KIND_COMBINE = 1;
  localparam int KIND_LOAD = 2;

  localparam int OP_READ = 0;
  localparam int OP_WRITE = 1;
  localparam int OP_IRQ = 2;
  localparam int OP_PEEK = 3;
  localparam int OP_HEADER_WRITE = 4;
  localparam int OP_DRAIN = 5;
  localparam int OP_BOTH = 6;

  typedef struct {
    int kind;
    logic [7:0] address;
    logic [31:0] data;
    logic [3:0] strobe;
    logic [31:0] expected;
    logic [1:0] response;
    string name;
  } reg_op_t;

  class Score;
    int passed;
    int failed;
    string phase;
    longint cycle;

    function void check(bit condition, string what);
      if (condition) begin
        passed++;
      end else begin
        failed++;
        if (failed <= 40) $display("FAIL [%s] cycle %0d: %s", phase, cycle, what);
      end
    endfunction

    function void value(longint actual, longint expected, int tag, string what);
      if (actual == expected) begin
        passed++;
      end else begin
        check(0, $sformatf("tag %0d %s is %0d, expected %0d", tag, what, actual, expected));
      end
    endfunction
  endclass

  class Desc;
    logic [63:0] beat0;
    logic [63:0] beat1;
    int bad, packet, tag;
    // testbench controls
    int length_error, load_delay, decode_delay, status, iterations, combine_delay, expect_wait;
    // expected values
    int qm, e, beats, row_len, z, words, ncb, fs, fe, fe_col, fe_lane;
    int rs[ROWS], rc[ROWS], rl[ROWS];
    int base, size, cols, kp, k, bg2, set, layers, iter_max, info, crc, length, mode, fill;
    // what the stand-ins saw
    longint load_cycle = -1;
    longint load_done_cycle = -1;
    longint entry_cycle = -1;
    longint beat1_cycle = -1;
    logic [63:0] payload[$];

    function void set_fields(int v[FIELDS]);
      {length_error, load_delay, decode_delay, status, iterations, combine_delay, expect_wait} = {
        v[0], v[1], v[2], v[3], v[4], v[5], v[6]
      };
      {qm, e, beats, row_len, z, words, ncb, fs, fe, fe_col, fe_lane} = {
        v[7], v[8], v[9], v[10], v[11], v[12], v[13], v[14], v[15], v[16], v[17]
      };
      for (int r = 0; r < ROWS; r++) begin
        rs[r] = v[18+r];
        rc[r] = v[18+ROWS+r];
        rl[r] = v[18+2*ROWS+r];
      end
      {base, size, cols, kp, k, bg2, set, layers, iter_max, info, crc, length, mode} = {
        v[42], v[43], v[44], v[45], v[46], v[47], v[48], v[49], v[50], v[51], v[52], v[53], v[54]
      };
      fill = v[56];
      tag = int'(beat0[15:0]);
    endfunction

    function int result_status();
      if (bad != 0) return int'(STATUS_BAD);
      if (length_error != 0) return int'(STATUS_LENGTH);
      return status;
    endfunction
  endclass


  // register accesses queued for the bus
  class RegScript;
    reg_op_t ops[$];

    function void op(int kind, logic [7:0] address, logic [31:0] data, logic [3:0] strobe,
                     logic [31:0] expected, logic [1:0] response, string name);
      ops.push_back('{kind, address, data, strobe, expected, response, name});
    endfunction

    function void read(logic [7:0] address, logic [31:0] expected, string name,
                       logic [1:0] response = OKAY);
      op(OP_READ, address, '0, '0, expected, response, name);
    endfunction

    function void write(logic [7:0] address, logic [31:0] data, string name,
                        logic [3:0] strobe = 4'hF, logic [1:0] response = OKAY);
      op(OP_WRITE, address, data, strobe, '0, response, name);
    endfunction

    function void counters(string name, int results, int pass, int fail, int error, int iterations);
      read(REG_CNT_RESULTS, results, {name, " CNT_RESULTS"});
      read(REG_CNT_PASS, pass, {name, " CNT_PASS"});
      read(REG_CNT_FAIL, fail, {name, " CNT_FAIL"});
      read(REG_CNT_ERROR, error, {name, " CNT_ERROR"});
      read(REG_CNT_ITERATIONS, iterations, {name, " CNT_ITERATIONS"});
    endfunction
  endclass

  logic   clk;
  logic   rst_n;
  longint cycle;
  Score   score;

  // DUT ports
  logic axil_awvalid, axil_awready, axil_wvalid, axil_wready, axil_bvalid, axil_bready;
  logic axil_arvalid, axil_arready, axil_rvalid, axil_rready;
  logic [7:0] axil_awaddr, axil_araddr;
  logic [31:0] axil_wdata, axil_rdata;
  logic [3:0] axil_wstrb;
  logic [1:0] axil_bresp, axil_rresp;
  logic job_tvalid, job_tready;
  logic [63:0] job_tdata;
  logic res_tvalid, res_tready, res_tlast;
  logic [63:0] res_tdata;
  logic irq;
  logic rcv_valid, rcv_ready, rcv_done, rcv_length_error;
  rcv_job_t rcv_job;
  logic comb_start, comb_new, comb_done;
  logic [REGION_W-1:0] comb_base;
  logic [REGION_WORD_W-1:0] comb_words;
  logic load_start, load_done, dec_start, dec_done;
  load_cfg_t load_cfg;
  dec_cfg_t  dec_cfg;
  out_cfg_t  out_cfg;
  logic out_valid, out_ready, out_last;
  logic [63:0] out_data;

  // copies taken on the falling edge, the values the next rising edge acts on
  logic axil_awready_s, axil_wready_s, axil_bvalid_s, axil_arready_s, axil_rvalid_s;
  logic [1:0] axil_bresp_s, axil_rresp_s;
  logic [31:0] axil_rdata_s;
  logic job_tready_s, res_tvalid_s, res_tready_s, res_tlast_s, irq_s;
  logic [63:0] res_tdata_s;
  logic rcv_valid_s, rcv_ready_s, comb_start_s, comb_new_s, load_start_s, dec_start_s;
  rcv_job_t rcv_job_s;
  logic [REGION_W-1:0] comb_base_s;
  logic [REGION_WORD_W-1:0] comb_words_s;
  load_cfg_t load_cfg_s;
  dec_cfg_t dec_cfg_s;
  out_cfg_t out_cfg_s;
  logic out_valid_s, out_ready_s;
  longint cycle_s;

  Desc list[$];
  RegScript regs;
  logic [31:0] peek_data;
  int vectors_fd;

  // position of each stand-in in the descriptor list
  int sent_count;
  int rcv_ptr;
  int comb_ptr;
  int load_ptr;
  int dec_ptr;
  int res_ptr;

  // behaviour knobs
  int job_gap;
  int rcv_ready_percent;
  int out_valid_percent;
  int res_ready_percent;
  bit rcv_hold;
  bit res_manual;
  bit in_reset_check;

  // results since the last counter clear
  int tally_results, tally_pass, tally_fail, tally_error, tally_iterations;
  int first_error_tag;
  int first_error_status;
  int idle_entry_max;
  bit saturated_seen;

  sop_ldpc_host #(
      .HARQ_WORDS(HARQ_WORDS)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_axil_awvalid    (axil_awvalid),
      .o_axil_awready    (axil_awready),
      .i_axil_awaddr     (axil_awaddr),
      .i_axil_awprot     (3'b000),
      .i_axil_wvalid     (axil_wvalid),
      .o_axil_wready     (axil_wready),
      .i_axil_wdata      (axil_wdata),
      .i_axil_wstrb      (axil_wstrb),
      .o_axil_bvalid     (axil_bvalid),
      .i_axil_bready     (axil_bready),
      .o_axil_bresp      (axil_bresp),
      .i_axil_arvalid    (axil_arvalid),
      .o_axil_arready    (axil_arready),
      .i_axil_araddr     (axil_araddr),
      .i_axil_arprot     (3'b000),
      .o_axil_rvalid     (axil_rvalid),
      .i_axil_rready     (axil_rready),
      .o_axil_rdata      (axil_rdata),
      .o_axil_rresp      (axil_rresp),
      .i_job_tvalid      (job_tvalid),
      .o_job_tready      (job_tready),
      .i_job_tdata       (job_tdata),
      .o_res_tvalid      (res_tvalid),
      .i_res_tready      (res_tready),
      .o_res_tdata       (res_tdata),
      .o_res_tlast       (res_tlast),
      .o_irq             (irq),
      .o_rcv_valid       (rcv_valid),
      .i_rcv_ready       (rcv_ready),
      .o_rcv_job         (rcv_job),
      .i_rcv_done        (rcv_done),
      .i_rcv_length_error(rcv_length_error),
      .o_comb_start      (comb_start),
      .o_comb_new        (comb_new),
      .o_comb_base       (comb_base),
      .o_comb_words      (comb_words),
      .i_comb_done       (comb_done),
      .o_load_start      (load_start),
      .o_load_cfg        (load_cfg),
      .i_load_done       (load_done),
      .o_dec_start       (dec_start),
      .o_dec_cfg         (dec_cfg),
      .o_out_cfg         (out_cfg),
      .i_dec_done        (dec_done),
      .i_out_valid       (out_valid),
      .o_out_ready       (out_ready),
      .i_out_data        (out_data),
      .i_out_last        (out_last)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    axil_awready_s = axil_awready;
    axil_wready_s  = axil_wready;
    axil_bvalid_s  = axil_bvalid;
    axil_bresp_s   = axil_bresp;
    axil_arready_s = axil_arready;
    axil_rvalid_s  = axil_rvalid;
    axil_rdata_s   = axil_rdata;
    axil_rresp_s   = axil_rresp;
    job_tready_s   = job_tready;
    res_tvalid_s   = res_tvalid;
    res_tready_s   = res_tready;
    res_tdata_s    = res_tdata;
    res_tlast_s    = res_tlast;
    irq_s          = irq;
    rcv_valid_s    = rcv_valid;
    rcv_ready_s    = rcv_ready;
    rcv_job_s      = rcv_job;
    comb_start_s   = comb_start;
    comb_new_s     = comb_new;
    comb_base_s    = comb_base;
    comb_words_s   = comb_words;
    load_start_s   = load_start;
    load_cfg_s     = load_cfg;
    dec_start_s    = dec_start;
    dec_cfg_s      = dec_cfg;
    out_cfg_s      = out_cfg;
    out_valid_s    = out_valid;
    out_ready_s    = out_ready;
    cycle_s        = cycle;
    score.cycle    = cycle;
  end

  function automatic int next_with(int from, int kind);
    int i = from;
    while (i < list.size()) begin
      if (kind == KIND_PACKET && list[i].packet != 0) break;
      if (kind == KIND_COMBINE && list[i].bad == 0) break;
      if (kind == KIND_LOAD && list[i].bad == 0 && list[i].length_error == 0) break;
      i++;
    end
    return i;
  endfunction

  // vectors, one phase line and then one line per descriptor
  function automatic int read_phase(output string name);
    int count;
    int v[FIELDS];
    int got = $fscanf(vectors_fd, " phase %s %d", name, count);
    if (got < 0) return -1;
    if (got != 2) $fatal(1, "vector file: phase line expected");
    for (int n = 0; n < count; n++) begin
      Desc d = new();
      int  fields = $fscanf(vectors_fd, "%h %h %d %d", d.beat0, d.beat1, d.bad, d.packet);
      for (int i = 0; i < FIELDS; i++) fields += $fscanf(vectors_fd, "%d", v[i]);
      if (fields != 4 + FIELDS) $fatal(1, "vector file: short descriptor line");
      d.set_fields(v);
      list.push_back(d);
    end
    return count;
  endfunction

  // Every testbench drive happens in the clocked block below, in a fixed order, and the
  // sequence at the end only queues work and reads state at the falling edge.

  typedef struct {
    logic [63:0] data;
    int gap;
    int index;
    bit second;
  } job_beat_t;

  typedef enum int {
    BUS_IDLE,
    BUS_AR,
    BUS_R,
    BUS_W,
    BUS_B,
    BUS_IRQ,
    BUS_HEADER_WAIT,
    BUS_HEADER_TAKEN,
    BUS_HEADER_SENT,
    BUS_HEADER_B,
    BUS_DRAIN,
    BUS_BOTH,
    BUS_BOTH_WAIT
  } bus_state_e;

  // requests from the sequence
  bit reset_request;
  job_beat_t job_beats[$];

  // job source
  int job_gap_left;

  // register bus
  bus_state_e bus_state;
  reg_op_t bus_op;
  bit aw_done;
  bit w_done;
  bit b_seen;
  bit r_seen;
  bit header_last;

  // stand-ins and result sink
  longint rcv_done_at;
  longint comb_done_at;
  int rcv_error_value;
  bit rcv_offered;
  bit load_active;
  int load_base;
  int load_end;
  longint load_done_at;
  bit load_done_driven;
  Desc loading;
  Desc last_loaded;
  longint dec_done_at;
  Desc decoding;
  logic [63:0] out_beats[$];
  logic out_lasts[$];
  int out_packets;
  bit header_next;
  bit header_offered;
  longint header_cycle;
  int payload_index;
  logic [63:0] held_data;
  bit held;

  always @(posedge clk) begin
    rst_n <= !reset_request;
    rcv_done <= 1'b0;
    rcv_length_error <= 1'b0;
    comb_done <= 1'b0;
    load_done <= 1'b0;
    dec_done <= 1'b0;
    if (in_reset_check && !rst_n) begin
      score.check(
          !job_tready_s && !res_tvalid_s && !axil_awready_s && !axil_wready_s
                  && !axil_arready_s && !axil_bvalid_s && !axil_rvalid_s && !rcv_valid_s
                  && !comb_start_s && !load_start_s && !dec_start_s && !out_ready_s,
          "every ready and valid output low in reset");
    end
    if (reset_request) begin
      job_tvalid <= 1'b0;
      job_gap_left = 0;
      axil_awvalid <= 1'b0;
      axil_wvalid  <= 1'b0;
      axil_arvalid <= 1'b0;
      bus_state = BUS_IDLE;
      rcv_ready <= 1'b0;
      rcv_done_at = -1;
      comb_done_at = -1;
      rcv_offered = 1'b0;
      load_active = 1'b0;
      load_done_at = -1;
      load_done_driven = 1'b0;
      last_loaded = null;
      dec_done_at = -1;
      out_beats.delete();
      out_lasts.delete();
      out_packets = 0;
      out_valid <= 1'b0;
      out_data  <= '0;
      out_last  <= 1'b0;
      header_next = 1'b1;
      header_offered = 1'b0;
      held = 1'b0;
      res_tready <= 1'b0;
    end else begin
      job_source();
      harq_loads();
      rate_recovery();
      harq_combine();
      decoder();
      output_buffers();
      result_sink();
      register_bus();
      // a load ends with the cycle of its done pulse
      if (load_done_driven) begin
        load_active = 1'b0;
        loading.load_done_cycle = cycle_s;
        last_loaded = loading;
      end
      load_done_driven = 1'b0;
      if (load_done_at == cycle_s) begin
        load_done <= 1'b1;
        load_done_driven = 1'b1;
        load_done_at = -1;
      end
    end
  end

  task automatic job_source();
    if (job_tvalid && job_tready_s) begin
      job_beat_t beat = job_beats.pop_front();
      if (beat.second) begin
        list[beat.index].beat1_cycle = cycle_s;
        sent_count = beat.index + 1;
      end
    end
    if (job_beats.size() != 0 && job_beats[0].gap != 0 && job_gap_left == 0) begin
      job_gap_left = job_beats[0].gap;
      job_beats[0].gap = 0;
    end
    if (job_gap_left != 0) begin
      job_gap_left--;
      job_tvalid <= 1'b0;
    end else begin
      job_tvalid <= job_beats.size() != 0;
      if (job_beats.size() != 0) job_tdata <= job_beats[0].data;
    end
  endtask

  task automatic harq_loads();
    Desc d;
    if (!load_start_s) return;
    if (load_ptr >= list.size()) begin
      score.check(0, "load without a descriptor");
      return;
    end
    d = list[load_ptr];
    score.check(!load_active, $sformatf("tag %0d load while a load runs", d.tag));
    score.value(load_cfg_s.base, d.base, d.tag, "load base");
    score.value(load_cfg_s.z, d.z, d.tag, "load z");
    score.value(load_cfg_s.words, d.words, d.tag, "load words");
    score.value(load_cfg_s.cols, d.cols, d.tag, "load cols");
    score.value(load_cfg_s.kp, d.kp, d.tag, "load kp");
    score.value(load_cfg_s.k, d.k, d.tag, "load k");
    score.value(load_cfg_s.ncb, d.ncb, d.tag, "load ncb");
    d.load_cycle = cycle_s;
    load_active = 1'b1;
    load_base = d.base;
    load_end = d.base + d.size;
    load_done_at = cycle_s + d.load_delay;
    loading = d;
    load_ptr = next_with(load_ptr + 1, KIND_LOAD);
  endtask

  task automatic rate_recovery();
    // a CB enters the combine stage in the cycle its job is first offered
    if (rcv_valid_s && !rcv_offered) begin
      if (rcv_ptr >= list.size()) begin
        score.check(0, "rate recovery job without a descriptor");
      end else begin
        Desc d = list[rcv_ptr];
        d.entry_cycle = cycle_s;
        score.value(comb_start_s, d.bad == 0, d.tag, "combine start with the job");
        if (d.expect_wait == NO_WAIT) begin
          score.check(load_active, $sformatf("tag %0d enters while an earlier load runs", d.tag));
        end
        if (d.expect_wait == MUST_WAIT) begin
          score.check(last_loaded != null && !load_active, $sformatf(
                      "tag %0d enters after the overlapping load ended", d.tag));
        end
      end
    end
    rcv_offered = rcv_valid_s && !rcv_ready_s;
    if (rcv_valid_s && rcv_ready_s && rcv_ptr < list.size()) begin
      Desc d = list[rcv_ptr];
      check_job(d, rcv_job_s);
      rcv_done_at = cycle_s + d.combine_delay;
      rcv_error_value = d.bad != 0 ? int'($urandom_range(1)) : d.length_error;
      if (d.bad == 0) comb_done_at = cycle_s + 1 + $urandom_range(d.combine_delay + 8);
      rcv_ptr = next_with(rcv_ptr + 1, KIND_PACKET);
    end
    if (rcv_done_at == cycle_s) begin
      rcv_done <= 1'b1;
      rcv_length_error <= rcv_error_value[0];
      rcv_done_at = -1;
    end
    if (comb_done_at == cycle_s) begin
      comb_done <= 1'b1;
      comb_done_at = -1;
    end
    rcv_ready <= !rcv_hold && ($urandom_range(99) < rcv_ready_percent);
  endtask

  function automatic void check_job(Desc d, rcv_job_t job);
    score.value(job.drop, d.bad != 0, d.tag, "job drop");
    if (d.bad != 0) return;
    score.value(job.combine, d.mode, d.tag, "job combine");
    score.value(job.qm, d.qm, d.tag, "job qm");
    score.value(job.e, d.e, d.tag, "job e");
    score.value(job.beats, d.beats, d.tag, "job beats");
    score.value(job.row_len, d.row_len, d.tag, "job row_len");
    score.value(job.z, d.z, d.tag, "job z");
    score.value(job.words, d.words, d.tag, "job words");
    score.value(job.ncb, d.ncb, d.tag, "job ncb");
    score.value(job.fill_start, d.fs, d.tag, "job fill_start");
    score.value(job.fill_end, d.fe, d.tag, "job fill_end");
    score.value(job.fill_end_pos.col, d.fe_col, d.tag, "job fill_end column");
    score.value(job.fill_end_pos.lane, d.fe_lane, d.tag, "job fill_end lane");
    for (int r = 0; r < d.qm; r++) begin
      score.value(job.row_start[r], d.rs[r], d.tag, $sformatf("job row %0d start", r));
      score.value(job.row_start_pos[r].col, d.rc[r], d.tag, $sformatf("job row %0d column", r));
      score.value(job.row_start_pos[r].lane, d.rl[r], d.tag, $sformatf("job row %0d lane", r));
    end
  endfunction

  task automatic harq_combine();
    Desc d;
    if (!comb_start_s) return;
    if (comb_ptr >= list.size()) begin
      score.check(0, "combine start without a descriptor");
      return;
    end
    d = list[comb_ptr];
    score.value(comb_base_s, d.base, d.tag, "combine base");
    score.value(comb_words_s, d.size, d.tag, "combine words");
    score.value(comb_new_s, d.mode == 0, d.tag, "combine new");
    score.check(!(load_active && d.base < load_end && load_base < d.base + d.size), $sformatf(
                "tag %0d combine starts while an overlapping region loads", d.tag));
    comb_ptr = next_with(comb_ptr + 1, KIND_COMBINE);
  endtask

  task automatic decoder();
    if (dec_start_s) begin
      if (dec_ptr >= list.size()) begin
        score.check(0, "decode without a descriptor");
      end else begin
        Desc d = list[dec_ptr];
        score.value(dec_cfg_s.bg2, d.bg2, d.tag, "decode bg2");
        score.value(dec_cfg_s.set, d.set, d.tag, "decode set");
        score.value(dec_cfg_s.z, d.z, d.tag, "decode z");
        score.value(dec_cfg_s.layers, d.layers, d.tag, "decode layers");
        score.value(dec_cfg_s.iter_max, d.iter_max, d.tag, "decode iter_max");
        score.value(dec_cfg_s.info_cols, d.info, d.tag, "decode info_cols");
        score.value(out_cfg_s.z, d.z, d.tag, "output z");
        score.value(out_cfg_s.kp, d.kp, d.tag, "output kp");
        score.value(out_cfg_s.crc, d.crc, d.tag, "output crc");
        score.value(out_cfg_s.length, d.length, d.tag, "output length");
        score.check(d.load_done_cycle >= 0 && d.load_done_cycle < cycle_s, $sformatf(
                    "tag %0d decode after its load", d.tag));
        dec_done_at = cycle_s + d.decode_delay;
        decoding = d;
        dec_ptr = next_with(dec_ptr + 1, KIND_LOAD);
      end
    end
    // the readout waits for a free output buffer
    if (dec_done_at >= 0 && cycle_s >= dec_done_at && out_packets < OUT_BUFFERS) begin
      logic [63:0] header = '0;
      int beats = (decoding.length + 63) / 64;
      dec_done <= 1'b1;
      dec_done_at   = -1;
      header[2:0]   = 3'(decoding.status);
      header[13:8]  = 6'(decoding.iterations);
      header[29:16] = 14'(decoding.length);
      out_beats.push_back(header);
      out_lasts.push_back(beats == 0);
      decoding.payload.delete();
      for (int b = 0; b < beats; b++) begin
        logic [63:0] word = {$urandom, $urandom};
        decoding.payload.push_back(word);
        out_beats.push_back(word);
        out_lasts.push_back(b == beats - 1);
      end
      out_packets++;
    end
  endtask

  task automatic output_buffers();
    bit taken = out_valid_s && out_ready_s;
    if (taken) begin
      if (out_lasts[0]) out_packets--;
      void'(out_beats.pop_front());
      void'(out_lasts.pop_front());
    end
    // a beat stays offered until taken
    if (!(out_valid_s && !taken)) begin
      out_valid <= out_beats.size() != 0 && $urandom_range(99) < out_valid_percent;
    end
    out_data <= out_beats.size() != 0 ? out_beats[0] : '0;
    out_last <= out_lasts.size() != 0 ? out_lasts[0] : 1'b0;
  endtask

  task automatic result_sink();
    if (res_tvalid_s && header_next && !header_offered) begin
      header_offered = 1'b1;
      header_cycle   = cycle_s;
    end
    if (held) begin
      score.check(res_tvalid_s && res_tdata_s == held_data, "result beat held until taken");
    end
    held = res_tvalid_s && !res_tready_s;
    held_data = res_tdata_s;
    if (res_tvalid_s && res_tready_s) take_result_beat();
    if (!res_manual) begin
      res_tready <= $urandom_range(99) < res_ready_percent;
    end else if (!(bus_state inside {BUS_HEADER_SENT, BUS_DRAIN})) begin
      res_tready <= 1'b0;
    end
  endtask

  task automatic take_result_beat();
    Desc d;
    if (res_ptr >= list.size()) begin
      score.check(0, "result without a descriptor");
      return;
    end
    d = list[res_ptr];
    if (header_next) begin
      int status = d.result_status();
      bit decoded = status == int'(STATUS_PASS) || status == int'(STATUS_FAIL);
      longint cycles = decoded ? header_cycle - d.load_cycle : 0;
      if (cycles > 65535) cycles = 65535;
      score.value(res_tdata_s[63:48], d.tag, d.tag, "result tag");
      score.value(res_tdata_s[2:0], status, d.tag, "result status");
      score.value(res_tdata_s[13:8], decoded ? d.iterations : 0, d.tag, "result iterations");
      score.value(res_tdata_s[29:16], decoded ? d.length : 0, d.tag, "result length");
      score.value(res_tdata_s[47:32], cycles, d.tag, "result cycles");
      score.value({res_tdata_s[31:30], res_tdata_s[15:14], res_tdata_s[7:3]}, 0, d.tag,
                  "result zero fields");
      score.value(res_tlast_s, !decoded || d.length == 0, d.tag, "result last on the header");
      if (cycles == 65535) saturated_seen = 1'b1;
      tally_results++;
      if (status == int'(STATUS_PASS)) tally_pass++;
      if (status == int'(STATUS_FAIL)) tally_fail++;
      if (!decoded) begin
        tally_error++;
        if (first_error_tag < 0) begin
          first_error_tag = d.tag;
          first_error_status = status;
        end
      end else begin
        tally_iterations += d.iterations;
      end
      header_next = 1'b0;
      header_offered = 1'b0;
      payload_index = 0;
    end else begin
      score.check(payload_index < d.payload.size(), $sformatf(
                  "tag %0d payload beat %0d expected", d.tag, payload_index));
      if (payload_index < d.payload.size()) begin
        score.check(res_tdata_s == d.payload[payload_index], $sformatf(
                    "tag %0d payload beat %0d", d.tag, payload_index));
        score.value(res_tlast_s, payload_index == d.payload.size() - 1, d.tag,
                    "result last on the last payload beat");
      end
      payload_index++;
    end
    if (res_tlast_s) begin
      header_next = 1'b1;
      res_ptr++;
    end
  endtask

  task automatic register_bus();
    unique case (bus_state)
      BUS_IDLE: begin
        if (regs.ops.size() != 0) begin
          bus_op  = regs.ops.pop_front();
          aw_done = 1'b0;
          w_done  = 1'b0;
          b_seen  = 1'b0;
          r_seen  = 1'b0;
          unique case (bus_op.kind)
            OP_READ, OP_PEEK: begin
              axil_arvalid <= 1'b1;
              axil_araddr  <= bus_op.address;
              bus_state = BUS_AR;
            end
            OP_WRITE: begin
              axil_awvalid <= 1'b1;
              axil_awaddr  <= bus_op.address;
              // data may trail the address by a cycle
              axil_wvalid  <= $urandom_range(1) == 0;
              axil_wdata   <= bus_op.data;
              axil_wstrb   <= bus_op.strobe;
              bus_state = BUS_W;
            end
            OP_IRQ: bus_state = BUS_IRQ;
            OP_HEADER_WRITE: bus_state = BUS_HEADER_WAIT;
            OP_DRAIN: begin
              res_tready <= 1'b1;
              bus_state = BUS_DRAIN;
            end
            default: begin
              // a write and a read offered together
              axil_awvalid <= 1'b1;
              axil_awaddr  <= bus_op.address;
              axil_wvalid  <= 1'b1;
              axil_wdata   <= bus_op.data;
              axil_wstrb   <= 4'hF;
              axil_arvalid <= 1'b1;
              axil_araddr  <= REG_ID;
              bus_state = BUS_BOTH;
            end
          endcase
        end
      end
      BUS_AR: begin
        if (axil_arready_s) begin
          axil_arvalid <= 1'b0;
          bus_state = BUS_R;
        end
      end
      BUS_R: begin
        if (axil_rvalid_s) begin
          score.value(axil_rresp_s, bus_op.response, 0, {bus_op.name, " read response"});
          peek_data = axil_rdata_s;
          if (bus_op.kind == OP_READ) begin
            score.check(axil_rdata_s == bus_op.expected, $sformatf(
                        "%s reads %h, expected %h", bus_op.name, axil_rdata_s, bus_op.expected));
          end
          bus_state = BUS_IDLE;
        end
      end
      BUS_W: begin
        if (axil_awvalid && axil_awready_s) aw_done = 1'b1;
        if (axil_wvalid && axil_wready_s) w_done = 1'b1;
        axil_awvalid <= !aw_done;
        axil_wvalid  <= !w_done;
        if (aw_done && w_done) bus_state = BUS_B;
      end
      BUS_B: begin
        if (axil_bvalid_s) begin
          score.value(axil_bresp_s, bus_op.response, 0, {bus_op.name, " write response"});
          bus_state = BUS_IDLE;
        end
      end
      BUS_IRQ: begin
        score.value(irq_s, bus_op.expected, 0, bus_op.name);
        bus_state = BUS_IDLE;
      end
      // the write acts in the cycle its header is sent
      BUS_HEADER_WAIT: begin
        if (res_tvalid_s && header_next) begin
          axil_awvalid <= 1'b1;
          axil_awaddr  <= bus_op.address;
          axil_wvalid  <= 1'b1;
          axil_wdata   <= bus_op.data;
          axil_wstrb   <= 4'hF;
          bus_state = BUS_HEADER_TAKEN;
        end
      end
      BUS_HEADER_TAKEN: begin
        score.check(axil_awready_s && axil_wready_s, {bus_op.name, " write taken at once"});
        axil_awvalid <= 1'b0;
        axil_wvalid  <= 1'b0;
        res_tready   <= 1'b1;
        bus_state = BUS_HEADER_SENT;
      end
      BUS_HEADER_SENT: begin
        score.check(res_tvalid_s && res_tready_s, {bus_op.name, " header sent as the write acts"});
        header_last = res_tlast_s;
        res_tready <= 1'b0;
        bus_state = BUS_HEADER_B;
      end
      BUS_HEADER_B: begin
        if (axil_bvalid_s) begin
          score.value(axil_bresp_s, OKAY, 0, {bus_op.name, " write response"});
          if (header_last) begin
            bus_state = BUS_IDLE;
          end else begin
            res_tready <= 1'b1;
            bus_state = BUS_DRAIN;
          end
        end
      end
      BUS_DRAIN: begin
        if (res_tvalid_s && res_tready_s && res_tlast_s) begin
          res_tready <= 1'b0;
          bus_state = BUS_IDLE;
        end
      end
      BUS_BOTH: begin
        score.check(axil_awready_s && axil_wready_s && axil_arready_s, bus_op.name);
        axil_awvalid <= 1'b0;
        axil_wvalid  <= 1'b0;
        axil_arvalid <= 1'b0;
        bus_state = BUS_BOTH_WAIT;
      end
      BUS_BOTH_WAIT: begin
        if (axil_bvalid_s) begin
          b_seen = 1'b1;
          score.value(axil_bresp_s, OKAY, 0, {bus_op.name, " write response"});
        end
        if (axil_rvalid_s) begin
          r_seen = 1'b1;
          score.value(axil_rdata_s, 32'h534F_504C, 0, {bus_op.name, " ID read"});
        end
        if (b_seen && r_seen) bus_state = BUS_IDLE;
      end
      default: bus_state = BUS_IDLE;
    endcase
  endtask

  function automatic void read_counters(string name);
    regs.counters(name, tally_results, tally_pass, tally_fail, tally_error, tally_iterations);
  endfunction

  function automatic void clear_tallies();
    tally_results = 0;
    tally_pass = 0;
    tally_fail = 0;
    tally_error = 0;
    tally_iterations = 0;
    first_error_tag = -1;
  endfunction

  task automatic run_reg_ops();
    do @(negedge clk); while (regs.ops.size() != 0 || bus_state != BUS_IDLE);
  endtask

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic void queue_descriptors(int first, int count, bit gap_first);
    for (int n = first; n < first + count; n++) begin
      int gap0 = (gap_first || n != first) ? $urandom_range(job_gap) : 0;
      int gap1 = $urandom_range(3) == 0 ? $urandom_range(job_gap) : 0;
      job_beats.push_back('{list[n].beat0, gap0, n, 1'b0});
      job_beats.push_back('{list[n].beat1, gap1, n, 1'b1});
    end
  endfunction

  // phase control
  function automatic int start_phase(output int first);
    string name;
    int count;
    first = list.size();
    count = read_phase(name);
    if (count < 0) return -1;
    score.phase = name;
    $display("phase %s: %0d descriptors from cycle %0d", name, count, cycle);
    // the pointers stood at the end of the list, which has grown
    rcv_ptr  = next_with(rcv_ptr, KIND_PACKET);
    comb_ptr = next_with(comb_ptr, KIND_COMBINE);
    load_ptr = next_with(load_ptr, KIND_LOAD);
    dec_ptr  = next_with(dec_ptr, KIND_LOAD);
    return count;
  endfunction

  task automatic wait_results(int last);
    longint start = cycle;
    while (res_ptr < last && cycle - start < PHASE_TIMEOUT) @(negedge clk);
    score.check(res_ptr >= last, $sformatf("results up to %0d arrive, %0d did", last, res_ptr));
  endtask

  // the first descriptor of a phase meets an idle block
  task automatic run_phase(int first, int count);
    Desc d = list[first];
    longint start = cycle;
    queue_descriptors(first, 1, 1'b0);
    while (d.packet != 0 && d.entry_cycle < 0 && cycle - start < 1000) @(negedge clk);
    if (d.packet != 0) begin
      longint waited = d.entry_cycle - d.beat1_cycle;
      score.check(d.entry_cycle >= 0 && waited <= IDLE_ENTRY_LIMIT, $sformatf(
                  "tag %0d job offered %0d cycles after its second beat", d.tag, waited));
      if (waited > idle_entry_max) idle_entry_max = int'(waited);
    end
    queue_descriptors(first + 1, count - 1, 1'b1);
    wait_results(first + count);
  endtask

  // the queue fills while the rate recovery holds off, then results back up
  task automatic status_phase(int first, int count);
    rcv_hold = 1'b1;
    job_gap  = 0;
    queue_descriptors(first, count, 1'b0);
    wait_cycles(400);
    // one descriptor waits in the combine stage and 16 in the queue
    score.value(sent_count - first, 17, 0, "descriptors accepted with the queue full");
    score.check(!job_tready_s, "job port holds off with the queue full");
    regs.read(REG_STATUS, 32'h0000_0110, "STATUS with the queue full");
    run_reg_ops();
    res_manual = 1'b1;
    rcv_hold   = 1'b0;
    wait_cycles(3000);
    regs.op(OP_PEEK, REG_STATUS, '0, '0, '0, OKAY, "STATUS with the result port stalled");
    run_reg_ops();
    score.value(peek_data[10:8], 3'b111, 0, "STATUS busy and pending bits, result port stalled");
    score.check(peek_data[4:0] < 16, "the queue drains into the stages");
    res_manual = 1'b0;
    wait_results(first + count);
    regs.read(REG_STATUS, 32'h0, "STATUS when idle");
    run_reg_ops();
  endtask

  task automatic collide_phase(int first, int count);
    res_manual = 1'b1;
    queue_descriptors(first, count, 1'b0);
    regs.write(REG_ERR_CAPTURE, 32'h8000_0000, "clear ERR_CAPTURE");
    regs.op(OP_DRAIN, '0, '0, '0, '0, OKAY, "first error result");
    regs.read(REG_ERR_CAPTURE, {1'b1, 12'b0, 3'(STATUS_BAD), 16'(list[first].tag)},
              "ERR_CAPTURE of an error");
    regs.write(REG_IRQ_STATUS, 32'h3, "clear IRQ_STATUS");
    regs.op(OP_HEADER_WRITE, REG_IRQ_STATUS, 32'h1, '0, '0, OKAY, "W1C of DONE");
    regs.read(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after W1C of DONE met a DONE event");
    regs.op(OP_HEADER_WRITE, REG_ERR_CAPTURE, 32'h8000_0000, '0, '0, OKAY, "ERR_CAPTURE clear");
    regs.read(REG_ERR_CAPTURE, {1'b1, 12'b0, 3'(STATUS_BAD), 16'(list[first+2].tag)},
              "ERR_CAPTURE after its clear met a new error");
    regs.op(OP_HEADER_WRITE, REG_CTRL, 32'h1, '0, '0, OKAY, "CNT_CLEAR");
    run_reg_ops();
    tally_results = 1;
    tally_pass = 1;
    tally_fail = 0;
    tally_error = 0;
    tally_iterations = list[first+3].iterations;
    read_counters("after CNT_CLEAR met a result");
    regs.write(REG_IRQ_STATUS, 32'h3, "clear IRQ_STATUS");
    regs.op(OP_HEADER_WRITE, REG_IRQ_STATUS, 32'h2, '0, '0, OKAY, "W1C of ERROR");
    regs.read(REG_IRQ_STATUS, 32'h2, "IRQ_STATUS after W1C of ERROR met an ERROR event");
    run_reg_ops();
    res_manual = 1'b0;
    wait_results(first + count);
    read_counters("after the collisions");
    run_reg_ops();
  endtask

  task automatic register_phase();
    logic [7:0] unmapped[4] = '{8'h34, 8'h38, 8'h80, 8'hFC};
    logic [31:0] capture = {1'b1, 12'b0, 3'(first_error_status), 16'(first_error_tag)};
    regs.read(REG_ID, 32'h534F_504C, "ID");
    regs.read(REG_VERSION, 32'h0000_0100, "VERSION");
    regs.read(REG_HARQ_WORDS, HARQ_WORDS, "HARQ_WORDS");
    regs.read(REG_CTRL, 0, "CTRL");
    regs.write(REG_ID, 32'h0, "write of ID");
    regs.write(REG_VERSION, 32'h0, "write of VERSION");
    regs.write(REG_HARQ_WORDS, 32'h0, "write of HARQ_WORDS");
    regs.write(REG_CNT_RESULTS, 32'h0, "write of CNT_RESULTS");
    regs.write(REG_STATUS, 32'hFFFF_FFFF, "write of STATUS");
    regs.read(REG_ID, 32'h534F_504C, "ID after a write");
    regs.read(REG_VERSION, 32'h0000_0100, "VERSION after a write");
    regs.read(REG_HARQ_WORDS, HARQ_WORDS, "HARQ_WORDS after a write");
    regs.read(REG_STATUS, 0, "STATUS after a write");
    for (int i = 0; i < 4; i++) begin
      regs.read(unmapped[i], 0, $sformatf("unmapped %h", unmapped[i]), SLVERR);
      regs.write(unmapped[i], 32'hFFFF_FFFF, $sformatf("unmapped %h", unmapped[i]), 4'hF, SLVERR);
    end
    read_counters("after traffic");
    // both events have happened, and the first error is held
    regs.read(REG_IRQ_STATUS, 32'h3, "IRQ_STATUS after traffic");
    regs.read(REG_ERR_CAPTURE, capture, "ERR_CAPTURE of the first error");
    regs.read(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after reset");
    regs.op(OP_IRQ, '0, '0, '0, 0, OKAY, "no interrupt while disabled");
    regs.write(REG_IRQ_ENABLE, 32'h3, "IRQ_ENABLE without strobes", 4'h0);
    regs.read(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after a write without strobes");
    regs.op(OP_IRQ, '0, '0, '0, 0, OKAY, "no interrupt after a write without strobes");
    regs.write(REG_IRQ_ENABLE, 32'hFFFF_FFFD, "IRQ_ENABLE DONE");
    regs.read(REG_IRQ_ENABLE, 32'h1, "IRQ_ENABLE DONE");
    regs.op(OP_IRQ, '0, '0, '0, 1, OKAY, "interrupt from DONE");
    regs.write(REG_IRQ_STATUS, 32'h1, "W1C of DONE without strobes", 4'h0);
    regs.read(REG_IRQ_STATUS, 32'h3, "IRQ_STATUS after W1C without strobes");
    regs.write(REG_IRQ_STATUS, 32'h1, "W1C of DONE");
    regs.op(OP_IRQ, '0, '0, '0, 0, OKAY, "interrupt gone with DONE cleared");
    regs.read(REG_IRQ_STATUS, 32'h2, "IRQ_STATUS after W1C of DONE");
    regs.write(REG_IRQ_ENABLE, 32'h2, "IRQ_ENABLE ERROR");
    regs.op(OP_IRQ, '0, '0, '0, 1, OKAY, "interrupt from ERROR");
    regs.write(REG_IRQ_STATUS, 32'hFFFF_FFFF, "W1C of both");
    regs.op(OP_IRQ, '0, '0, '0, 0, OKAY, "interrupt gone with ERROR cleared");
    regs.read(REG_IRQ_STATUS, 0, "IRQ_STATUS after W1C of both");
    regs.write(REG_ERR_CAPTURE, 32'h7FFF_FFFF, "ERR_CAPTURE write without VALID");
    regs.read(REG_ERR_CAPTURE, capture, "ERR_CAPTURE after a write without VALID");
    regs.write(REG_ERR_CAPTURE, 32'h8000_0000, "ERR_CAPTURE W1C");
    regs.read(REG_ERR_CAPTURE, capture & 32'h7FFF_FFFF, "ERR_CAPTURE after W1C");
    regs.write(REG_CTRL, 32'h1, "CNT_CLEAR");
    run_reg_ops();
    clear_tallies();
    read_counters("after CNT_CLEAR");
    run_reg_ops();
  endtask

  // reset with results sent, CBs in the stages and descriptors queued
  task automatic reset_phase(int first, int count);
    int after_first;
    int after_count;
    queue_descriptors(first, count, 1'b1);
    while (res_ptr < first + 8) @(negedge clk);
    wait_cycles($urandom_range(50));
    while (!(u_dut.decode_busy && u_dut.desc_count != 0) && res_ptr < first + count) begin
      @(negedge clk);
    end
    score.check(u_dut.decode_busy && u_dut.desc_count != 0,
                "reset meets a CB in decode and descriptors in the queue");
    in_reset_check = 1'b1;
    reset_request  = 1'b1;
    job_beats.delete();
    wait_cycles(5);
    // every descriptor in flight is dropped without a result
    after_count = start_phase(after_first);
    rcv_ptr = next_with(after_first, KIND_PACKET);
    comb_ptr = next_with(after_first, KIND_COMBINE);
    load_ptr = next_with(after_first, KIND_LOAD);
    dec_ptr = next_with(after_first, KIND_LOAD);
    res_ptr = after_first;
    clear_tallies();
    // a job beat, a write and a read in the first cycle after reset
    queue_descriptors(after_first, 1, 1'b0);
    regs.op(OP_BOTH, REG_IRQ_ENABLE, 32'h3, '0, '0, OKAY, "access in the first cycle after reset");
    reset_request = 1'b0;
    @(negedge clk);
    score.check(rst_n && job_tvalid && job_tready,
                "job beat accepted in the first cycle after reset");
    in_reset_check = 1'b0;
    regs.read(REG_IRQ_ENABLE, 32'h3, "IRQ_ENABLE written in the first cycle after reset");
    regs.read(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
    regs.read(REG_ERR_CAPTURE, 32'h0, "ERR_CAPTURE after reset");
    read_counters("after reset");
    run_reg_ops();
    queue_descriptors(after_first + 1, after_count - 1, 1'b1);
    wait_results(after_first + after_count);
    read_counters("after traffic following reset");
    run_reg_ops();
  endtask

  initial begin
    string path;
    int first;
    int count;
    score = new();
    regs = new();
    cycle = 0;
    rst_n = 1'b0;
    reset_request = 1'b1;
    job_tvalid = 1'b0;
    job_tdata = '0;
    axil_awvalid = 1'b0;
    axil_awaddr = '0;
    axil_wvalid = 1'b0;
    axil_wdata = '0;
    axil_wstrb = '0;
    axil_bready = 1'b1;
    axil_arvalid = 1'b0;
    axil_araddr = '0;
    axil_rready = 1'b1;
    bus_state = BUS_IDLE;
    rcv_hold = 1'b0;
    res_manual = 1'b0;
    in_reset_check = 1'b1;
    first_error_tag = -1;
    idle_entry_max = 0;
    saturated_seen = 1'b0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "+vectors=<file> missing");
    vectors_fd = $fopen(path, "r");
    if (vectors_fd == 0) $fatal(1, "cannot open %s", path);

    wait_cycles(4);
    reset_request = 1'b0;
    wait_cycles(2);
    in_reset_check = 1'b0;

    // phases in the order of the vector file
    forever begin
      count = start_phase(first);
      if (count < 0) break;
      case (score.phase)
        "derived", "reject": begin
          job_gap = 8;
          rcv_ready_percent = 70;
          out_valid_percent = 80;
          res_ready_percent = 80;
        end
        "overlap": rcv_ready_percent = 100;
        "traffic": begin
          job_gap = 3;
          rcv_ready_percent = 30;
          out_valid_percent = 40;
          res_ready_percent = 30;
        end
        default: begin
          job_gap = 2;
          rcv_ready_percent = 70;
          out_valid_percent = 80;
          res_ready_percent = 80;
        end
      endcase
      case (score.phase)
        "status":  status_phase(first, count);
        "collide": collide_phase(first, count);
        "reset":   reset_phase(first, count);
        default:   run_phase(first, count);
      endcase
      if (score.phase == "traffic") register_phase();
    end

    score.check(saturated_seen, "a cycle count saturated at 65,535");
    $display("job offered to the rate recovery at most %0d cycles after the second beat",
             idle_entry_max);
    $display("%0d passed, %0d failed", score.passed, score.failed);
    $finish;
  end

  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on BLKSEQ */
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
