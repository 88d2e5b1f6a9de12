module tb_pattern;
  import sop_pkg::*;

  localparam int SETUP_LIMIT = 100;
  localparam int FIRST_LEAF_LIMIT = 4;
  localparam int TIMEOUT = 5000;
  localparam int POP_EVERY_CYCLE = 0;
  localparam int POP_RANDOM_GAPS = 1;
  localparam int POP_RESTART = 2;

  typedef struct {
    int k;
    int e;
    int n_log;
    int mode;
    int pop_mode;
    int restart_at;
    int kind[$];
    int index[$];
  } case_t;

  logic                   clk;
  logic                   rst_n;
  logic                   cmd_valid;
  logic                   cmd_ready;
  logic       [BUF_W-1:0] cmd_buf;
  job_t                   cmd_job;
  logic                   done;
  logic                   dec_start;
  logic       [BUF_W-1:0] dec_buf;
  logic                   leaf_type_valid;
  leaf_type_t             leaf_type;
  logic                   leaf_type_pop;

  case_t                  cases           [$];
  int                     passed;
  int                     failed;
  int                     setup_max;

  sop_pattern u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cmd_valid      (cmd_valid),
      .o_cmd_ready      (cmd_ready),
      .i_cmd_buf        (cmd_buf),
      .i_cmd_job        (cmd_job),
      .o_done           (done),
      .i_dec_start      (dec_start),
      .i_dec_buf        (dec_buf),
      .o_leaf_type_valid(leaf_type_valid),
      .o_leaf_type      (leaf_type),
      .i_leaf_type_pop  (leaf_type_pop)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic string case_name(int id);
    return $sformatf(
        "case %0d (K=%0d E=%0d N=%0d mode=%0d pop=%0d)",
        id,
        cases[id].k,
        cases[id].e,
        1 << cases[id].n_log,
        cases[id].mode,
        cases[id].pop_mode
    );
  endfunction

  function automatic void report(bit ok, string name, string reason);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: %s", name, reason);
    end
  endfunction

  task automatic read_cases(string path);
    int fd;
    int count;
    int code;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    code = $fscanf(fd, "%d", count);
    for (int i = 0; i < count; i++) begin
      case_t item;
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d",
          item.k,
          item.e,
          item.n_log,
          item.mode,
          item.pop_mode,
          item.restart_at
      );
      if (code != 6) $fatal(1, "bad case header %0d", i);
      for (int u = 0; u < (1 << item.n_log); u++) begin
        int kind;
        int index;
        code = $fscanf(fd, "%d %d", kind, index);
        item.kind.push_back(kind);
        item.index.push_back(index);
      end
      cases.push_back(item);
    end
    $fclose(fd);
  endtask

  // setup command, timed from the handshake to the done pulse
  task automatic run_setup(int id, logic [BUF_W-1:0] buffer);
    int cycles;
    cmd_buf = buffer;
    cmd_job.tag = TAG_W'($urandom);
    cmd_job.rnti = RNTI_W'($urandom);
    cmd_job.e = E_W'(cases[id].e);
    cmd_job.k = K_W'(cases[id].k);
    cmd_job.n_log = N_LOG_W'(cases[id].n_log);
    cmd_job.mode = rm_mode_e'(cases[id].mode);
    cmd_valid = 1'b1;
    while (!cmd_ready) @(negedge clk);
    @(negedge clk);
    cmd_valid = 1'b0;
    cmd_job = '0;
    cycles = 1;
    while (!done && cycles <= TIMEOUT) begin
      @(negedge clk);
      cycles++;
    end
    if (cycles > setup_max) setup_max = cycles;
    report(cycles <= SETUP_LIMIT, {"setup ", case_name(id)}, $sformatf("%0d cycles", cycles));
  endtask

  // leaf-type stream, checked against the reference at every pop
  task automatic run_decode(int id, logic [BUF_W-1:0] buffer);
    int n;
    int leaf;
    int waited;
    int cycles;
    bit restarted;
    bit first_seen;
    string error;
    n = 1 << cases[id].n_log;
    leaf = 0;
    waited = 0;
    cycles = 0;
    restarted = 0;
    first_seen = 0;
    error = "";
    dec_buf = buffer;
    dec_start = 1'b1;
    @(negedge clk);
    dec_start = 1'b0;
    while (leaf < n && error == "" && cycles < TIMEOUT) begin
      cycles++;
      waited++;
      leaf_type_pop = 1'b0;
      if (leaf_type_valid) first_seen = 1;
      if (cases[id].pop_mode == POP_RESTART && !restarted && leaf == cases[id].restart_at) begin
        restarted = 1;
        dec_start = 1'b1;
        leaf = 0;
        waited = 0;
        first_seen = 0;
      end else if (leaf == 0 && !first_seen && !leaf_type_valid) begin
        if (waited >= FIRST_LEAF_LIMIT) error = "leaf 0 late";
      end else if (!leaf_type_valid) begin
        if (cases[id].pop_mode != POP_RANDOM_GAPS) begin
          error = $sformatf("stall before leaf %0d", leaf);
        end
      end else if (cases[id].pop_mode != POP_RANDOM_GAPS || $urandom_range(2) != 0) begin
        if (int'(leaf_type.kind) != cases[id].kind[leaf] ||
                     (leaf_type.kind != LEAF_FROZEN &&
                      int'(leaf_type.index) != cases[id].index[leaf])) begin
          error = $sformatf(
              "leaf %0d is %0d/%0d, expected %0d/%0d",
              leaf,
              leaf_type.kind,
              leaf_type.index,
              cases[id].kind[leaf],
              cases[id].index[leaf]
          );
        end
        leaf_type_pop = 1'b1;
        leaf++;
      end
      @(negedge clk);
      dec_start = 1'b0;
    end
    leaf_type_pop = 1'b0;
    if (error == "" && leaf < n) error = "timeout";
    for (int i = 0; i < 4 && error == ""; i++) begin
      if (leaf_type_valid) error = "leaf after the last";
      @(negedge clk);
    end
    report(error == "", {"decode ", case_name(id)}, error);
  endtask

  initial begin
    string path;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors");
    read_cases(path);
    passed = 0;
    failed = 0;
    setup_max = 0;
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd_buf = '0;
    cmd_job = '0;
    dec_start = 1'b0;
    dec_buf = '0;
    leaf_type_pop = 1'b0;
    repeat (3) @(negedge clk);
    if (cmd_ready || leaf_type_valid) begin
      report(0, "reset", "ready or valid high in reset");
    end
    rst_n = 1'b1;
    @(negedge clk);

    // each decode overlaps the setup of the next case in the other buffer
    run_setup(0, 1'b0);
    for (int id = 0; id < cases.size(); id++) begin
      fork
        run_decode(id, BUF_W'(id % 2));
        if (id + 1 < cases.size()) run_setup(id + 1, BUF_W'((id + 1) % 2));
      join
    end

    $display("longest setup %0d cycles", setup_max);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
