module tb_select_net;

  parameter int L = 8;
  parameter logic [31:0] PIPE_AFTER = 32'h24;
  parameter int VECTORS = 20000;
  parameter int SEED = 1;

  localparam int METRIC_W = 12;
  localparam int INDEX_W = $clog2(2 * L);
  localparam int SLOT_W = $clog2(L);
  localparam int KEY_W = 1 + METRIC_W + INDEX_W;
  localparam int ELEMENT_W = KEY_W + SLOT_W;
  localparam logic [METRIC_W-1:0] METRIC_MAX = '1;

  typedef logic [ELEMENT_W-1:0] element_t;
  typedef logic [2*L-1:0][ELEMENT_W-1:0] vector_t;

  logic clk;
  logic rst_n;

  logic in_valid;
  logic [2*L-1:0] in_dead;
  logic [2*L-1:0][METRIC_W-1:0] in_metric;
  logic [2*L-1:0][INDEX_W-1:0] in_index;

  logic out_valid;
  logic [L-1:0] out_dead;
  logic [L-1:0][METRIC_W-1:0] out_metric;
  logic [L-1:0][INDEX_W-1:0] out_index;
  logic [L-1:0][SLOT_W-1:0] out_pair;

  vector_t expected_queue[$];
  bit distinct_queue[$];
  int sent;
  int passed = 0;
  int failed = 0;

  sop_select_net #(
      .L         (L),
      .METRIC_W  (METRIC_W),
      .PIPE_AFTER(PIPE_AFTER)
  ) dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (in_valid),
      .i_dead  (in_dead),
      .i_metric(in_metric),
      .i_index (in_index),
      .o_valid (out_valid),
      .o_dead  (out_dead),
      .o_metric(out_metric),
      .o_index (out_index),
      .o_pair  (out_pair)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic logic [KEY_W-1:0] key_of(element_t element);
    return KEY_W'(element >> SLOT_W);
  endfunction

  function automatic void sort_by_key(ref element_t elements[$]);
    elements.sort() with (key_of(item));
  endfunction

  function automatic logic [METRIC_W-1:0] random_metric(int style);
    case (style)
      0: return METRIC_W'($urandom);
      1: return METRIC_W'($urandom_range(0, 3));
      2: return METRIC_MAX - METRIC_W'($urandom_range(0, 3));
      default: return METRIC_W'($urandom_range(0, 40));
    endcase
  endfunction

  // children as the decoder builds them: distinct indices from a permutation
  // of order values, charged child not below its sibling, each element ending
  // in its input pair
  function automatic vector_t decoder_children();
    vector_t children;
    int order[L];
    logic [6:0] charge;
    int live_style = $urandom_range(0, 4);
    int metric_style = $urandom_range(0, 3);
    foreach (order[s]) order[s] = s;
    order.shuffle();
    for (int s = 0; s < L; s++) begin
      logic dead;
      logic [METRIC_W-1:0] metric;
      logic [METRIC_W:0] sum;
      logic [METRIC_W-1:0] charged;
      case (live_style)
        0: dead = 1'b0;
        1: dead = 1'b1;
        2: dead = ($urandom_range(0, 7) != 0);
        3: dead = (s != 0);
        default: dead = 1'($urandom);
      endcase
      metric = random_metric(metric_style);
      charge = ($urandom_range(0, 3) == 0) ? 7'(0) : 7'($urandom_range(0, 127));
      sum = {1'b0, metric} + (METRIC_W + 1)'(charge);
      charged = sum[METRIC_W] ? METRIC_MAX : sum[METRIC_W-1:0];
      children[2*s] = {dead, metric, INDEX_W'(2 * order[s]), SLOT_W'(s)};
      children[2*s+1] = {dead, charged, INDEX_W'(2 * order[s] + 1), SLOT_W'(s)};
    end
    return children;
  endfunction

  // any keys, ties included, each pair put in key order
  function automatic vector_t arbitrary_children();
    vector_t children;
    int metric_style = $urandom_range(0, 3);
    for (int c = 0; c < 2 * L; c++) begin
      children[c] = {
        1'($urandom_range(0, 3) == 0),
        random_metric(metric_style),
        INDEX_W'($urandom_range(0, 2)),
        SLOT_W'(c / 2)
      };
    end
    for (int p = 0; p < L; p++) begin
      if (key_of(children[2*p]) > key_of(children[2*p+1])) begin
        element_t swap = children[2*p];
        children[2*p]   = children[2*p+1];
        children[2*p+1] = swap;
      end
    end
    return children;
  endfunction

  // design-review case R4 at L = 4: pairs (1,5), (2,6), (3,4), (9,9)
  function automatic vector_t review_case();
    vector_t children;
    int metrics[8] = '{1, 5, 2, 6, 3, 4, 9, 9};
    for (int c = 0; c < 2 * L; c++) begin
      children[c] = {1'b0, METRIC_W'(c < 8 ? metrics[c] : 100 + c), INDEX_W'(c), SLOT_W'(c / 2)};
    end
    return children;
  endfunction

  task automatic drive(vector_t children, bit distinct);
    for (int c = 0; c < 2 * L; c++) begin
      {in_dead[c], in_metric[c], in_index[c]} = KEY_W'(children[c] >> SLOT_W);
    end
    in_valid = 1'b1;
    expected_queue.push_back(children);
    distinct_queue.push_back(distinct);
  endtask

  // the kept keys must be the L smallest, and with distinct keys the whole
  // elements must match
  task automatic check_output();
    vector_t children;
    bit distinct;
    element_t reference[$];
    element_t kept[$];
    bit ok = 1'b1;
    children = expected_queue.pop_front();
    distinct = distinct_queue.pop_front();
    for (int c = 0; c < 2 * L; c++) reference.push_back(children[c]);
    sort_by_key(reference);
    for (int k = 0; k < L; k++) begin
      kept.push_back({out_dead[k], out_metric[k], out_index[k], out_pair[k]});
    end
    sort_by_key(kept);
    for (int k = 0; k < L; k++) begin
      if (key_of(kept[k]) != key_of(reference[k])) ok = 1'b0;
      if (distinct && kept[k] != reference[k]) ok = 1'b0;
    end
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 5) begin
        $display("mismatch L=%0d: inputs %p kept %p", L, children, kept);
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      check_output();
    end
  end

  initial begin
    void'($urandom(SEED));
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_dead = '0;
    in_metric = '0;
    in_index = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    if (L == 4) begin
      @(negedge clk);
      drive(review_case(), 1'b1);
    end

    sent = 0;
    while (sent < VECTORS) begin
      @(negedge clk);
      if ($urandom_range(0, 7) == 0) begin
        in_valid = 1'b0;
      end else if ($urandom_range(0, 3) == 0) begin
        drive(arbitrary_children(), 1'b0);
      end else begin
        drive(decoder_children(), 1'b1);
      end
      if (in_valid) sent++;
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (10) @(negedge clk);

    if (expected_queue.size() != 0) begin
      $display("%0d results missing", expected_queue.size());
      failed += expected_queue.size();
    end
    $display("select_net L=%0d: %0d passed, %0d failed", L, passed, failed);
    $finish;
  end

endmodule
