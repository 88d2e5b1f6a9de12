module tb_graph;
  import sop_ldpc_pkg::*;

  localparam int TIMEOUT = 4000;
  localparam int QUIET_CYCLES = 12;
  localparam int NO_SHIFT = -1;

  logic     clk;
  logic     rst_n;
  logic     start;
  logic     stop;
  dec_cfg_t cfg;
  logic     edge_valid;
  logic     edge_ready;
  edge_t    edge_out;

  sop_ldpc_graph dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_start     (start),
      .i_stop      (stop),
      .i_cfg       (cfg),
      .o_edge_valid(edge_valid),
      .i_edge_ready(edge_ready),
      .o_edge      (edge_out)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // expected shift of every (layer, column), NO_SHIFT where the base graph has no entry
  int    expect_shift  [LAYERS_MAX] [COLS];
  int    degree        [LAYERS_MAX];
  bit    seen          [      COLS];
  int    first_col     [ EDGES_MAX];
  int    passed;
  int    failed;
  int    errors;

  // case settings
  int    bg2;
  int    z;
  int    set_index;
  int    layers;
  int    stop_after;
  int    ready_percent;

  // received sequence
  int    taken;
  int    index_expect;
  int    layer_expect;
  int    pos_expect;
  int    iteration;
  bit    held;
  edge_t held_edge;

  task automatic error(input string text);
    if (errors < 10) begin
      $display("error: bg%0d z=%0d set=%0d layers=%0d edge %0d: %s", bg2 + 1, z, set_index, layers,
               taken, text);
    end
    errors++;
  endtask

  task automatic check_edge(input edge_t e);
    int expected;
    if (int'(e.layer) != layer_expect || int'(e.pos) != pos_expect) begin
      error(
          $sformatf(
          "layer %0d pos %0d, expected layer %0d pos %0d", e.layer, e.pos, layer_expect, pos_expect
          ));
    end
    if (int'(e.index) != index_expect) begin
      error($sformatf("index %0d, expected %0d", e.index, index_expect));
    end
    if (e.first != (pos_expect == 0) || e.last != (pos_expect == degree[layer_expect] - 1)) begin
      error(
          $sformatf(
          "first %0b last %0b at pos %0d of %0d", e.first, e.last, pos_expect, degree[layer_expect]
          ));
    end
    if (e.iter_last != (e.last && layer_expect == layers - 1)) begin
      error($sformatf("iter_last %0b", e.iter_last));
    end
    if (int'(e.col) >= COLS) begin
      error($sformatf("column %0d outside the graph", e.col));
    end else begin
      expected = expect_shift[layer_expect][e.col];
      if (expected == NO_SHIFT) begin
        error($sformatf("column %0d is not in layer %0d", e.col, layer_expect));
      end else if (int'(e.shift) != expected) begin
        error($sformatf("column %0d shift %0d, expected %0d", e.col, e.shift, expected));
      end
      if (seen[e.col]) begin
        error($sformatf("column %0d twice in layer %0d", e.col, layer_expect));
      end
      seen[e.col] = 1'b1;
    end

    // every iteration repeats the order of the first
    if (iteration == 0) begin
      first_col[index_expect] = int'(e.col);
    end else if (first_col[index_expect] != int'(e.col)) begin
      error($sformatf("column %0d, first iteration had %0d", e.col, first_col[index_expect]));
    end

    index_expect++;
    if (pos_expect == degree[layer_expect] - 1) begin
      foreach (seen[c]) seen[c] = 1'b0;
      pos_expect = 0;
      if (layer_expect == layers - 1) begin
        layer_expect = 0;
        index_expect = 0;
        iteration++;
      end else begin
        layer_expect++;
      end
    end else begin
      pos_expect++;
    end
  endtask

  task automatic read_case(input int fd);
    int count;
    int shift;
    logic [COL_W-1:0] col;
    void'($fscanf(fd, "%d %d %d %d %d", bg2, z, set_index, layers, stop_after));
    foreach (expect_shift[l, c]) expect_shift[l][c] = NO_SHIFT;
    for (int l = 0; l < layers; l++) begin
      void'($fscanf(fd, "%d", count));
      degree[l] = count;
      for (int k = 0; k < count; k++) begin
        void'($fscanf(fd, "%d %d", col, shift));
        expect_shift[l][col] = shift;
      end
    end
  endtask

  // a reset after reset_after edges replaces the stop when reset_after is above zero
  task automatic drive_case(input int reset_after);
    int cycles;
    int quiet;
    int bubbles;
    ready_percent = 30 + 35 * $urandom_range(2);
    errors = 0;
    taken = 0;
    index_expect = 0;
    layer_expect = 0;
    pos_expect = 0;
    iteration = 0;
    held = 1'b0;
    foreach (seen[c]) seen[c] = 1'b0;

    cfg.bg2 = bg2[0];
    cfg.set = SET_W'(set_index);
    cfg.z = Z_W'(z);
    cfg.layers = LAYER_W'(layers);
    cfg.iter_max = ITER_W'($urandom_range(63, 1));
    cfg.info_cols = INFO_COL_W'($urandom_range(22, 10));
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;

    // take edges until the stop point, then stop in a random cycle
    cycles  = 0;
    bubbles = 0;
    while (taken < stop_after && cycles < TIMEOUT + 2 * stop_after) begin
      edge_ready <= ($urandom_range(99) < ready_percent);
      @(posedge clk);
      cycles++;
      if (held && !(edge_valid && edge_out == held_edge)) begin
        error("edge changed or dropped while not taken");
      end
      held = edge_valid && !edge_ready;
      if (taken > 0 && !edge_valid) begin
        bubbles++;
      end
      held_edge = edge_out;
      if (edge_valid && edge_ready) begin
        check_edge(edge_out);
        taken++;
      end
      if (reset_after > 0 && taken == reset_after) begin
        break;
      end
    end

    // nothing is offered after the first cycle of reset
    if (reset_after > 0) begin
      rst_n <= 1'b0;
      edge_ready <= 1'b1;
      @(posedge clk);
      quiet = 0;
      repeat (3) begin
        @(posedge clk);
        quiet += int'(edge_valid);
      end
      if (quiet != 0) begin
        error($sformatf("edge offered in %0d cycles of reset", quiet));
      end
      rst_n <= 1'b1;
      edge_ready <= 1'b0;
      count_case($sformatf("reset after %0d edges", reset_after));
      return;
    end

    // with ready always high the edges come back to back
    if (ready_percent == 100 && bubbles != 0) begin
      error($sformatf("%0d cycles without an edge under constant ready", bubbles));
    end
    if (taken < stop_after) begin
      error($sformatf("only %0d of %0d edges in %0d cycles", taken, stop_after, cycles));
    end
    edge_ready <= 1'b0;
    repeat ($urandom_range(3)) @(posedge clk);
    stop <= 1'b1;
    @(posedge clk);
    stop <= 1'b0;
    quiet = 0;
    repeat (QUIET_CYCLES) begin
      edge_ready <= 1'($urandom_range(1));
      @(posedge clk);
      quiet += int'(edge_valid);
    end
    if (quiet != 0) begin
      error($sformatf("edge offered in %0d cycles after the stop", quiet));
    end

    count_case("");
  endtask

  task automatic count_case(input string what);
    if (errors == 0) begin
      passed++;
    end else begin
      $display("fail: bg%0d z=%0d set=%0d layers=%0d %s, %0d errors", bg2 + 1, z, set_index,
               layers, what, errors);
      failed++;
    end
  endtask

  initial begin
    string path;
    int fd;
    int cases;
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("error: no +vectors file");
      $display("0 passed, 1 failed");
      $finish;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("error: cannot open %s", path);
      $display("0 passed, 1 failed");
      $finish;
    end
    void'($fscanf(fd, "%d", cases));

    rst_n = 1'b0;
    start = 1'b0;
    stop = 1'b0;
    edge_ready = 1'b0;
    cfg = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    passed = 0;
    failed = 0;
    for (int n = 0; n < cases; n++) begin
      read_case(fd);
      drive_case(0);
    end

    // reset in mid-stream, then the same case from a start in the first cycle after reset
    if (cases != 0) begin
      drive_case(stop_after / 2 + 1);
      drive_case(0);
    end
    if (cases == 0) begin
      failed++;
    end
    $fclose(fd);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
