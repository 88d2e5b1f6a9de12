module tb_select;
  import sop_pkg::*;

  parameter int DECODES = 300;
  parameter int SEED = 1;

  localparam int SURV_LATENCY = 1;
  localparam int INDEX_W = SLOT_W + 1;
  localparam int KEY_W = 1 + METRIC_W + INDEX_W;

  typedef struct packed {
    logic                dead;
    logic [METRIC_W-1:0] metric;
    logic [INDEX_W-1:0]  index;
    logic                bit_value;
  } child_t;

  logic clk;
  logic rst_n;

  logic dec_start;
  logic leaf_valid;
  llr_vec_t leaf_llr;
  leaf_type_t leaf_type;
  logic kill_valid;
  logic [L-1:0] kill;

  logic surv_valid;
  slot_vec_t surv_parent;
  logic [L-1:0] surv_bit;
  logic [L-1:0] live;
  metric_vec_t metric;
  slot_vec_t order;

  // reference state, indexed by order value
  logic ref_live[L];
  logic [METRIC_W-1:0] ref_metric[L];

  int llr_style;
  int passed = 0;
  int failed = 0;

  sop_select dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_dec_start  (dec_start),
      .i_leaf_valid (leaf_valid),
      .i_leaf_llr   (leaf_llr),
      .i_leaf_type  (leaf_type),
      .i_kill_valid (kill_valid),
      .i_kill       (kill),
      .o_surv_valid (surv_valid),
      .o_surv_parent(surv_parent),
      .o_surv_bit   (surv_bit),
      .o_live       (live),
      .o_metric     (metric),
      .o_order      (order)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic logic [METRIC_W-1:0] saturating_add(logic [METRIC_W-1:0] a, int b);
    int sum = int'(a) + b;
    return (sum > int'(METRIC_MAX)) ? METRIC_MAX : METRIC_W'(sum);
  endfunction

  function automatic int magnitude(logic signed [LLR_W-1:0] llr);
    return (llr < 0) ? -int'(llr) : int'(llr);
  endfunction

  function automatic logic [LLR_W-1:0] random_llr();
    case (llr_style)
      0: return LLR_W'($urandom_range(0, 254) - 127);
      1: return LLR_W'($urandom_range(0, 4) - 2);
      2: return ($urandom_range(0, 3) == 0) ? LLR_W'($urandom_range(0, 254) - 127) : LLR_W'(-127);
      default: begin
        case ($urandom_range(
            0, 2
        ))
          0: return LLR_W'(-127);
          1: return LLR_W'(127);
          default: return '0;
        endcase
      end
    endcase
  endfunction

  task automatic record(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("%0t: %s mismatch", $time, what);
    end
  endtask

  task automatic check_state(string what);
    bit ok = 1'b1;
    for (int s = 0; s < L; s++) begin
      if (live[s] != ref_live[order[s]]) ok = 1'b0;
      if (metric[s] != ref_metric[order[s]]) ok = 1'b0;
    end
    if (!ok) begin
      $display("dut live %b metric %p order %p", live, metric, order);
      $display("ref live %p metric %p", ref_live, ref_metric);
    end
    record(ok, what);
  endtask

  // leaf LLRs by order value, driven to the slot that holds that order value
  task automatic drive_leaf(leaf_kind_e kind, output logic [LLR_W-1:0] llr_by_order[L]);
    for (int v = 0; v < L; v++) llr_by_order[v] = random_llr();
    for (int s = 0; s < L; s++) leaf_llr[s] = llr_by_order[order[s]];
    leaf_type.kind = kind;
    leaf_type.index = KC_W'($urandom);
    leaf_valid = 1'b1;
  endtask

  // leaf inputs carry garbage between leaves
  task automatic idle_leaf();
    leaf_valid = 1'b0;
    for (int s = 0; s < L; s++) leaf_llr[s] = LLR_W'($urandom);
    leaf_type = leaf_type_t'($urandom);
  endtask

  task automatic start_decode();
    dec_start = 1'b1;
    @(negedge clk);
    dec_start = 1'b0;
    for (int v = 0; v < L; v++) begin
      ref_live[v]   = (v == 0);
      ref_metric[v] = '0;
    end
    check_state("decode start");
  endtask

  task automatic frozen_leaf();
    logic [LLR_W-1:0] llr_by_order[L];
    drive_leaf(LEAF_FROZEN, llr_by_order);
    @(negedge clk);
    idle_leaf();
    for (int v = 0; v < L; v++) begin
      if (llr_by_order[v][LLR_W-1]) begin
        ref_metric[v] = saturating_add(ref_metric[v], magnitude(llr_by_order[v]));
      end
    end
    check_state("frozen leaf");
  endtask

  // the crc leaf LLRs only matter to sop_crc
  task automatic crc_leaf();
    /* verilator lint_off UNUSEDSIGNAL */
    logic [LLR_W-1:0] llr_by_order[L];
    /* verilator lint_on UNUSEDSIGNAL */
    logic kill_by_order[L];
    int kill_chance = $urandom_range(0, 3);
    drive_leaf(LEAF_CRC, llr_by_order);
    @(negedge clk);
    idle_leaf();
    for (int v = 0; v < L; v++) begin
      kill_by_order[v] = ref_live[v] && ($urandom_range(0, 3) < kill_chance);
    end
    for (int s = 0; s < L; s++) kill[s] = kill_by_order[order[s]];
    kill_valid = 1'b1;
    @(negedge clk);
    kill_valid = 1'b0;
    kill = '0;
    for (int v = 0; v < L; v++) begin
      if (kill_by_order[v]) ref_live[v] = 1'b0;
    end
    check_state("crc leaf");
  endtask

  task automatic payload_leaf();
    logic [LLR_W-1:0] llr_by_order[L];
    slot_vec_t old_order;
    slot_vec_t new_parent;
    logic [L-1:0] new_bit;
    child_t children[$];
    child_t survivors[L];
    int cycles;
    bit ok;
    drive_leaf(LEAF_PAYLOAD, llr_by_order);
    old_order = order;

    // reference: sixteen children, the eight smallest under (dead, metric, index)
    for (int v = 0; v < L; v++) begin
      logic hard = llr_by_order[v][LLR_W-1];
      children.push_back('{!ref_live[v], ref_metric[v], INDEX_W'(2 * v), hard});
      children.push_back('{!ref_live[v], saturating_add(ref_metric[v], magnitude(llr_by_order[v])),
                         INDEX_W'(2 * v + 1), !hard});
    end
    children.sort() with (KEY_W'(item >> 1));
    for (int k = 0; k < L; k++) begin
      int rank = 0;
      for (int other = 0; other < L; other++) begin
        if (children[other].index < children[k].index) rank++;
      end
      survivors[rank] = children[k];
    end

    @(negedge clk);
    idle_leaf();
    cycles = 1;
    while (!surv_valid && cycles < 10) begin
      @(negedge clk);
      cycles++;
    end
    record(cycles == SURV_LATENCY, "survivor latency");

    // parent order value and bit of every new slot
    ok = 1'b1;
    new_parent = surv_parent;
    new_bit = surv_bit;
    @(negedge clk);
    for (int s = 0; s < L; s++) begin
      if (old_order[new_parent[s]] != survivors[order[s]].index[INDEX_W-1:1]) ok = 1'b0;
      if (new_bit[s] != survivors[order[s]].bit_value) ok = 1'b0;
    end
    record(ok, "survivor parent and bit");

    for (int v = 0; v < L; v++) begin
      ref_live[v]   = !survivors[v].dead;
      ref_metric[v] = survivors[v].metric;
    end
    check_state("payload leaf");
    @(negedge clk);
  endtask

  initial begin
    void'($urandom(SEED));
    rst_n = 1'b0;
    dec_start = 1'b0;
    leaf_valid = 1'b0;
    leaf_llr = '0;
    leaf_type = '0;
    kill_valid = 1'b0;
    kill = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // reset state equals the decode-start state
    for (int v = 0; v < L; v++) begin
      ref_live[v]   = (v == 0);
      ref_metric[v] = '0;
    end
    check_state("reset");

    for (int d = 0; d < DECODES; d++) begin
      int leaves;
      int payload_share;
      leaves = $urandom_range(10, 120);
      payload_share = $urandom_range(1, 6);
      llr_style = $urandom_range(0, 3);
      start_decode();
      for (int leaf = 0; leaf < leaves; leaf++) begin
        int pick;
        pick = $urandom_range(0, 9);
        if (pick < payload_share) begin
          payload_leaf();
        end else if (pick == 9) begin
          crc_leaf();
        end else begin
          frozen_leaf();
        end
        if ($urandom_range(0, 7) == 0) @(negedge clk);
      end
    end

    $display("select: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
