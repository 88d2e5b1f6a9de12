module tb_select_crc;
  import sop_pkg::*;

  parameter int SEED = 1;

  localparam int SURV_WAIT = 3;
  localparam int OUTCOME_WAIT = 16;

  logic clk;
  logic rst_n;

  logic dec_start;
  logic [K_W-1:0] dec_k;
  logic [RNTI_W-1:0] dec_rnti;
  logic leaf_valid;
  llr_vec_t leaf_llr;
  leaf_type_t leaf_type;
  logic tree_done;

  logic surv_valid;
  slot_vec_t surv_parent;
  logic [L-1:0] surv_bit;
  logic [L-1:0] live;
  metric_vec_t metric;
  slot_vec_t order;

  logic kill_valid;
  logic [L-1:0] kill;
  logic early_stop;
  logic outcome_valid;
  result_status_e outcome_status;
  logic [SLOT_W-1:0] outcome_slot;
  logic [METRIC_W-1:0] outcome_metric;

  // outcome monitor
  int outcome_count;
  int early_stop_count;
  result_status_e seen_status;
  logic [SLOT_W-1:0] seen_slot;
  logic [METRIC_W-1:0] seen_metric;
  logic [SLOT_W-1:0] seen_order;
  logic seen_live;

  int passed = 0;
  int failed = 0;

  sop_select u_select (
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

  sop_crc u_crc (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_dec_start     (dec_start),
      .i_dec_k         (dec_k),
      .i_dec_rnti      (dec_rnti),
      .i_leaf_valid    (leaf_valid),
      .i_leaf_llr      (leaf_llr),
      .i_leaf_type     (leaf_type),
      .i_surv_valid    (surv_valid),
      .i_surv_parent   (surv_parent),
      .i_surv_bit      (surv_bit),
      .i_live          (live),
      .i_metric        (metric),
      .i_order         (order),
      .i_tree_done     (tree_done),
      .o_kill_valid    (kill_valid),
      .o_kill          (kill),
      .o_early_stop    (early_stop),
      .o_outcome_valid (outcome_valid),
      .o_outcome_status(outcome_status),
      .o_outcome_slot  (outcome_slot),
      .o_outcome_metric(outcome_metric)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      outcome_count <= 0;
      early_stop_count <= 0;
    end
    if (outcome_valid) begin
      outcome_count <= outcome_count + 1;
      seen_status <= outcome_status;
      seen_slot <= outcome_slot;
      seen_metric <= outcome_metric;
      seen_order <= order[outcome_slot];
      seen_live <= live[outcome_slot];
    end
    if (early_stop) early_stop_count <= early_stop_count + 1;
  end

  // leaf inputs carry garbage between leaves
  task automatic idle_leaf();
    leaf_valid = 1'b0;
    for (int s = 0; s < L; s++) leaf_llr[s] = LLR_W'($urandom);
    leaf_type = leaf_type_t'($urandom);
  endtask

  task automatic random_gap();
    if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 3)) @(negedge clk);
  endtask

  // one decode from the vector file
  task automatic run_case(int file, output string errors);
    string name;
    int k;
    int rnti;
    int leaves;
    logic [1:0] kind;
    logic [KC_W-1:0] index;
    int llr_by_order[L];
    logic [L-1:0] kill_by_order;
    int expect_status;
    int expect_order;
    int expect_metric;
    logic [L-1:0] expect_live;
    int expect_metrics[L];
    int cycles;
    int outcomes_before;
    int early_stops_before;
    string tied;

    errors = "";
    if ($fscanf(file, "%s %d %d %d", name, k, rnti, leaves) != 4)
      $fatal(1, "vector file ends early");

    // decode start, then room for the initial syndrome steps
    dec_k = K_W'(k);
    dec_rnti = RNTI_W'(rnti);
    dec_start = 1'b1;
    @(negedge clk);
    dec_start = 1'b0;
    outcomes_before = outcome_count;
    early_stops_before = early_stop_count;
    repeat (8 + k / 8) @(negedge clk);

    for (int leaf = 0; leaf < leaves; leaf++) begin
      void'($fscanf(file, "%d %d", kind, index));
      for (int v = 0; v < L; v++) void'($fscanf(file, "%d", llr_by_order[v]));
      void'($fscanf(file, "%d", kill_by_order));

      // leaf LLRs by order value, driven to the slot that holds that order value
      for (int s = 0; s < L; s++) leaf_llr[s] = LLR_W'(llr_by_order[order[s]]);
      leaf_type.kind = leaf_kind_e'(kind);
      leaf_type.index = index;
      leaf_valid = 1'b1;
      @(negedge clk);
      idle_leaf();

      case (leaf_kind_e'(kind))
        LEAF_CRC: begin
          if (!kill_valid) begin
            errors = {errors, $sformatf(" no kill after crc leaf %0d;", leaf)};
          end
          for (int s = 0; s < L; s++) begin
            if (live[s] && kill[s] != kill_by_order[order[s]]) begin
              errors = {errors, $sformatf(" kill of slot %0d at leaf %0d;", s, leaf)};
            end
          end
          @(negedge clk);
        end
        LEAF_PAYLOAD: begin
          cycles = 1;
          while (!surv_valid && cycles < SURV_WAIT) begin
            @(negedge clk);
            cycles++;
          end
          if (!surv_valid) errors = {errors, $sformatf(" no survivors at leaf %0d;", leaf)};
          repeat (2) @(negedge clk);
        end
        default: ;
      endcase
      random_gap();
    end
    if ($fscanf(
            file, "%d %d %d %d", expect_status, expect_order, expect_metric, expect_live
        ) != 4) begin
      $fatal(1, "vector file ends early");
    end
    for (int v = 0; v < L; v++) void'($fscanf(file, "%d", expect_metrics[v]));

    // list state before the end of the tree
    @(negedge clk);
    tied = "";
    for (int s = 0; s < L; s++) begin
      if (live[s] != expect_live[order[s]]) begin
        errors = {errors, $sformatf(" live of slot %0d (order %0d);", s, order[s])};
      end else if (live[s] && int'(metric[s]) != expect_metrics[order[s]]) begin
        errors = {
          errors, $sformatf(" metric %0d of slot %0d (order %0d);", metric[s], s, order[s])
        };
      end
      if (live[s]) tied = {tied, $sformatf(" %0d:%0d", s, order[s])};
    end

    tree_done = 1'b1;
    @(negedge clk);
    tree_done = 1'b0;
    repeat (OUTCOME_WAIT) @(negedge clk);

    if (outcome_count - outcomes_before != 1 || early_stop_count != early_stops_before) begin
      errors = {
        errors,
        $sformatf(
            " %0d outcomes, %0d early stops;",
            outcome_count - outcomes_before,
            early_stop_count - early_stops_before
        )
      };
    end
    if (int'(seen_status) != expect_status || int'(seen_metric) != expect_metric ||
        int'(seen_order) != expect_order || !seen_live) begin
      errors = {errors, " winner;"};
    end
    $display(
        "%s: k %0d rnti 0x%04x, live slot:order%s, expected status %0d order %0d metric %0d, seen status %0d slot %0d order %0d metric %0d%s",
        name, k, rnti, tied, expect_status, expect_order, expect_metric, seen_status, seen_slot,
        seen_order, seen_metric, (errors == "") ? "" : {", FAIL:", errors});
  endtask

  initial begin
    string path;
    string errors;
    int file;
    int count;

    void'($urandom(SEED));
    rst_n = 1'b0;
    dec_start = 1'b0;
    dec_k = '0;
    dec_rnti = '0;
    tree_done = 1'b0;
    idle_leaf();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    if (!$value$plusargs("VECTORS=%s", path)) $fatal(1, "no +VECTORS file given");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    void'($fscanf(file, "%d", count));
    if (count == 0) $fatal(1, "no cases in %s", path);

    for (int c = 0; c < count; c++) begin
      run_case(file, errors);
      if (errors == "") passed++;
      else failed++;
    end
    $fclose(file);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
