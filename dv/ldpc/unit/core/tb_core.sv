module tb_core;
  import sop_ldpc_pkg::*;
  import sop_ldpc_tables_pkg::*;
  import tb_core_pkg::*;

  localparam int SEED = 1;
  localparam int TIMEOUT = 60000;
  localparam int SLOTS = 3;
  localparam int GRAPH_LATENCY = 1;
  localparam int BG1_INFO = 22;
  localparam int BG2_INFO = 10;

  typedef struct {
    int edge_index;
    int iteration;
    int slot;
    int layer_number;
    int cycle;
  } event_t;

  logic                                clk;
  logic                                rst_n;

  logic                                dec_start;
  dec_cfg_t                            dec_cfg;
  logic                                dec_done;
  logic                                load_valid;
  app_load_t                           load;
  logic                                graph_start;
  logic                                graph_stop;
  logic                                edge_valid;
  logic                                edge_ready;
  edge_t                               edge_info;
  logic                                shift_in_valid;
  logic        [   Z_W-1:0]            shift_z;
  logic        [   Z_W-1:0]            shift_delta;
  logic        [ LANES-1:0][APP_W-1:0] shift_in_data;
  logic                                shift_out_valid;
  logic        [ LANES-1:0][APP_W-1:0] shift_out_data;
  logic                                lane_start;
  logic                                lane_issue_valid;
  lane_issue_t                         lane_issue;
  logic                                lane_write_valid;
  lane_write_t                         lane_write;
  logic        [ LANES-1:0][APP_W-1:0] lane_app_new;
  logic                                lane_parity_valid;
  logic                                lane_parity_ok;
  logic                                lane_flip_valid;
  logic                                lane_flip;
  logic                                hd_valid;
  logic                                hd_ready;
  logic        [ LANES-1:0]            hd;
  logic                                hd_last;
  logic        [ITER_W-1:0]            iterations;
  logic                                stop_met;

  sop_ldpc_core dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_dec_start        (dec_start),
      .i_dec_cfg          (dec_cfg),
      .o_dec_done         (dec_done),
      .i_load_valid       (load_valid),
      .i_load             (load),
      .o_graph_start      (graph_start),
      .o_graph_stop       (graph_stop),
      .i_edge_valid       (edge_valid),
      .o_edge_ready       (edge_ready),
      .i_edge             (edge_info),
      .o_shift_valid      (shift_in_valid),
      .o_shift_z          (shift_z),
      .o_shift_delta      (shift_delta),
      .o_shift_data       (shift_in_data),
      .i_shift_valid      (shift_out_valid),
      .i_shift_data       (shift_out_data),
      .o_lane_start       (lane_start),
      .o_lane_issue_valid (lane_issue_valid),
      .o_lane_issue       (lane_issue),
      .o_lane_write_valid (lane_write_valid),
      .o_lane_write       (lane_write),
      .i_lane_app         (lane_app_new),
      .i_lane_parity_valid(lane_parity_valid),
      .i_lane_parity_ok   (lane_parity_ok),
      .i_lane_flip_valid  (lane_flip_valid),
      .i_lane_flip        (lane_flip),
      .o_hd_valid         (hd_valid),
      .i_hd_ready         (hd_ready),
      .o_hd               (hd),
      .o_hd_last          (hd_last),
      .o_iterations       (iterations),
      .o_stop_met         (stop_met)
  );

  tb_core_graph u_graph (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_start     (graph_start),
      .i_stop      (graph_stop),
      .i_cfg       (dec_cfg),
      .o_edge_valid(edge_valid),
      .i_edge_ready(edge_ready),
      .o_edge      (edge_info)
  );

  tb_core_shift u_shift (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(shift_in_valid),
      .i_z    (shift_z),
      .i_delta(shift_delta),
      .i_data (shift_in_data),
      .o_valid(shift_out_valid),
      .o_data (shift_out_data)
  );

  tb_core_lanes u_lanes (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_start       (lane_start),
      .i_z           (dec_cfg.z),
      .i_issue_valid (lane_issue_valid),
      .i_issue       (lane_issue),
      .i_app         (shift_out_data),
      .i_write_valid (lane_write_valid),
      .i_write       (lane_write),
      .o_app_new     (lane_app_new),
      .o_parity_valid(lane_parity_valid),
      .o_parity_ok   (lane_parity_ok),
      .o_flip_valid  (lane_flip_valid),
      .o_flip        (lane_flip)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // expected outcome of the code block
  int                 stop_iteration;
  bit                 expect_met;
  int                 info_cols;
  int                 ready_percent;

  // monitor state
  logic   [APP_W-1:0] app_ref          [COLS] [LANES];
  bit                 pending          [COLS];
  bit                 monitor_on;
  logic               load_valid_last;
  int                 cycle;
  int                 errors;
  int                 expect_edge;
  int                 expect_iteration;
  int                 instances;
  int                 current_slot;
  int                 in_flight;
  int                 last_issue_cycle [   $];
  event_t             v_queue          [   $];
  event_t             replay_queue     [   $];
  event_t             w_queue          [   $];
  int                 writes;
  int                 dropped;
  int                 boundary_cycles  [   $];
  int                 columns_out;
  int                 done_expected;
  int                 done_count;
  int                 stop_count;
  int                 start_cycle;
  int                 done_cycle;
  bit                 readout;
  bit                 timed_out;

  function automatic void error(string text);
    if (errors < 20) $display("cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  task automatic clear_monitor();
    foreach (pending[c]) pending[c] = 1'b0;
    expect_edge      = 0;
    expect_iteration = 0;
    instances        = 0;
    current_slot     = 0;
    in_flight        = 0;
    writes           = 0;
    dropped          = 0;
    columns_out      = 0;
    done_expected    = -1;
    done_count       = 0;
    stop_count       = 0;
    start_cycle      = -1;
    done_cycle       = -1;
    readout          = 1'b0;
    last_issue_cycle.delete();
    v_queue.delete();
    replay_queue.delete();
    w_queue.delete();
    boundary_cycles.delete();
  endtask

  // checks, on the values of the cycle that ends at this edge
  always @(posedge clk) begin
    load_valid_last <= load_valid;
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (monitor_on) check_cycle();
    end
  end

  task automatic check_cycle();
    event_t             event_v;
    event_t             event_w;
    event_t             issued;
    int                 e;
    int                 col;
    int                 shift;
    logic   [APP_W-1:0] value;

    if (dec_start) start_cycle = cycle;
    if (graph_stop) begin
      stop_count++;
      readout = 1'b1;
    end
    if (edge_valid && edge_ready && readout) error("edge taken after the graph stop");

    // vectors reaching the lanes
    if (v_queue.size() != 0 && v_queue[0].cycle == cycle) begin
      event_v = v_queue.pop_front();
      e       = event_v.edge_index;
      col     = edge_col[e];
      shift   = edge_shift[e];
      if (!shift_out_valid) error($sformatf("no vector at V of edge %0d", e));
      for (int lane = 0; lane < LANES; lane++) begin
        value = (lane < z) ? app_ref[col][(lane+shift)%z] : '0;
        if (shift_out_data[lane] !== value) begin
          error($sformatf(
                "edge %0d column %0d lane %0d at V: %02h, expected %02h",
                e,
                col,
                lane,
                shift_out_data[lane],
                value
                ));
          break;
        end
      end
    end

    // phase 1
    if (lane_issue_valid) begin
      e   = expect_edge;
      col = edge_col[e];
      if (int'(lane_issue.index) != e || int'(lane_issue.layer) != edge_layer[e]
          || int'(lane_issue.pos) != edge_pos[e]
          || lane_issue.first != (e == layer_start[edge_layer[e]])
          || lane_issue.last != (e == layer_start[edge_layer[e]+1] - 1)
          || lane_issue.iter0 != (expect_iteration == 0)) begin
        error($sformatf(
              "issue of edge %0d layer %0d iter0 %0b, expected edge %0d of iteration %0d",
              lane_issue.index,
              lane_issue.layer,
              lane_issue.iter0,
              e,
              expect_iteration
              ));
      end
      if (lane_issue.first) begin
        current_slot = instances % SLOTS;
        last_issue_cycle.push_back(-1);
        instances++;
        in_flight++;
        if (in_flight > SLOTS) error("more than three layers in flight");
      end
      if (int'(lane_issue.slot) != current_slot)
        error($sformatf("slot %0d, expected %0d", lane_issue.slot, current_slot));
      if (!dut.u_app.i_rd_en || int'(dut.u_app.i_rd_addr) != col) begin
        error($sformatf("issue of column %0d without its read", col));
      end
      if (pending[col]) error($sformatf("read of column %0d before its write-back", col));
      if (expect_iteration > stop_iteration + 1) error("issue beyond one speculative iteration");
      if (expect_iteration >= int'(dec_cfg.iter_max)) error("issue beyond the iteration limit");
      pending[col] = 1'b1;
      if (lane_issue.last) last_issue_cycle[instances-1] = cycle;
      issued = '{e, expect_iteration, current_slot, instances - 1, cycle + ISSUE_TO_APP};
      v_queue.push_back(issued);
      replay_queue.push_back(issued);
      expect_edge = (e == edges - 1) ? 0 : e + 1;
      if (e == edges - 1) expect_iteration++;
    end else if (dut.u_app.i_rd_en && !readout) begin
      error("APP read without an issue");
    end

    // phase 2
    if (lane_write_valid) begin
      if (replay_queue.size() == 0) begin
        error("write with nothing issued");
      end else begin
        event_w = replay_queue.pop_front();
        e = event_w.edge_index;
        if (int'(lane_write.index) != e || int'(lane_write.slot) != event_w.slot
            || int'(lane_write.layer) != edge_layer[e] || int'(lane_write.pos) != edge_pos[e]
            || lane_write.first != (e == layer_start[edge_layer[e]])
            || lane_write.last != (e == layer_start[edge_layer[e]+1] - 1)) begin
          error($sformatf(
                "write of edge %0d slot %0d, expected edge %0d slot %0d",
                lane_write.index,
                lane_write.slot,
                e,
                event_w.slot
                ));
        end
        if (last_issue_cycle[event_w.layer_number] < 0
            || cycle < last_issue_cycle[event_w.layer_number] + ISSUE_TO_APP + 1) begin
          error($sformatf("write of edge %0d before V_last + 1", e));
        end
        event_w.cycle = cycle + WRITE_TO_APP;
        w_queue.push_back(event_w);
      end
    end

    // write-back, only for the iterations up to the stop
    if (w_queue.size() != 0 && w_queue[0].cycle == cycle) begin
      event_w = w_queue.pop_front();
      e       = event_w.edge_index;
      col     = edge_col[e];
      shift   = edge_shift[e];
      if (event_w.iteration <= stop_iteration) begin
        if (!dut.u_app.i_wr_en || int'(dut.u_app.i_wr_addr) != col
            || dut.u_app.i_wr_data !== lane_app_new || dut.u_app.i_wr_mask !== '1) begin
          error($sformatf("write-back of edge %0d to column %0d missing or wrong", e, col));
        end
        for (int lane = 0; lane < z; lane++) begin
          app_ref[col][(lane+shift)%z] = lane_app_new[lane];
        end
        writes++;
        if (e == edges - 1) boundary_cycles.push_back(cycle);
      end else begin
        dropped++;
        if (dut.u_app.i_wr_en) error($sformatf("write-back of abandoned edge %0d", e));
      end
      pending[col] = 1'b0;
      if (e == layer_start[edge_layer[e]+1] - 1) in_flight--;
    end else if (dut.u_app.i_wr_en && !load_valid_last) begin
      error("APP write without a write-back");
    end

    // readout
    if (hd_valid && hd_ready) begin
      if (columns_out >= info_cols) begin
        error("column after the last");
      end else begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (hd[lane] !== ((lane < z) ? app_ref[columns_out][lane][APP_W-1] : 1'b0)) begin
            error($sformatf("readout column %0d lane %0d: %0b", columns_out, lane, hd[lane]));
            break;
          end
        end
        if (hd_last != (columns_out == info_cols - 1)) error("last flag on the wrong column");
        if (int'(iterations) != stop_iteration + 1 || stop_met != expect_met) begin
          error($sformatf(
                "%0d iterations stop %0b, expected %0d and %0b",
                iterations,
                stop_met,
                stop_iteration + 1,
                expect_met
                ));
        end
        if (hd_last) done_expected = cycle + 1;
        columns_out++;
      end
    end
    if (dec_done) begin
      if (done_count != 0 || cycle != done_expected) error("done not right after the last column");
      done_count++;
      done_cycle = cycle;
    end
  endtask

  // output handshake
  always @(negedge clk) begin
    hd_ready <= ($urandom_range(99) < ready_percent);
  end

  // tables
  function automatic void finish_table(int layer_count);
    layers = layer_count;
    edges  = layer_start[layers];
    for (int l = 0; l < layers; l++) begin
      for (int e = layer_start[l]; e < layer_start[l+1]; e++) begin
        edge_layer[e] = l;
        edge_pos[e]   = e - layer_start[l];
      end
    end
  endfunction

  function automatic int set_of(int z_value);
    for (int k = 0; k < LIFT_COUNT; k++) begin
      if (int'(LIFT_Z[k]) == z_value) return int'(LIFT_SET[k]);
    end
    $fatal(1, "Z = %0d is not a lifting size", z_value);
    return 0;
  endfunction

  function automatic void table_bg(bit bg2, int z_value, int layer_count);
    logic [SET_W-1:0] set_index = SET_W'(set_of(z_value));
    z = z_value;
    for (int l = 0; l <= layer_count; l++) begin
      layer_start[l] = bg2 ? int'(BG2_ROW_START[l]) : int'(BG1_ROW_START[l]);
    end
    for (int e = 0; e < layer_start[layer_count]; e++) begin
      edge_col[e]   = bg2 ? int'(BG2_COL[e]) : int'(BG1_COL[e]);
      edge_shift[e] = (bg2 ? int'(BG2_SHIFT[set_index][e]) : int'(BG1_SHIFT[set_index][e])) % z;
    end
    finish_table(layer_count);
  endfunction

  // random layers of distinct columns below col_count
  function automatic void table_random(int z_value, int layer_count, int col_count, int degree_max);
    int e = 0;
    bit used  [COLS];
    z = z_value;
    for (int l = 0; l < layer_count; l++) begin
      int degree = $urandom_range((degree_max < col_count) ? degree_max : col_count, 1);
      layer_start[l] = e;
      foreach (used[c]) used[c] = 1'b0;
      for (int k = 0; k < degree; k++) begin
        int c;
        do c = $urandom_range(col_count - 1); while (used[c]);
        used[c]       = 1'b1;
        edge_col[e]   = c;
        edge_shift[e] = $urandom_range(z - 1);
        e++;
      end
    end
    layer_start[layer_count] = e;
    finish_table(layer_count);
  endfunction

  // every layer has the same columns, read in the reverse order of the layer before, so each
  // layer waits for the last write of the one before
  function automatic void table_chain(int z_value, int layer_count, int degree);
    z = z_value;
    for (int l = 0; l <= layer_count; l++) layer_start[l] = l * degree;
    for (int l = 0; l < layer_count; l++) begin
      for (int k = 0; k < degree; k++) begin
        edge_col[l*degree+k]   = (l % 2 == 0) ? k : degree - 1 - k;
        edge_shift[l*degree+k] = (l * 7 + k * 3) % z;
      end
    end
    finish_table(layer_count);
  endfunction

  // layers on disjoint columns, so the next iteration's first layers finish phase 1 before
  // the decision and the stop drops their writes
  function automatic void table_disjoint(int z_value, int layer_count, int degree);
    z = z_value;
    for (int l = 0; l <= layer_count; l++) layer_start[l] = l * degree;
    for (int e = 0; e < layer_count * degree; e++) begin
      edge_col[e]   = e % COLS;
      edge_shift[e] = (e * 5) % z;
    end
    finish_table(layer_count);
  endfunction

  // stop rule choices: the rule first holds in iteration converge (iter_max means never),
  // every earlier iteration fails by one parity check or one flip, and the iteration after
  // the rule held fails too so that its early results must be ignored
  function automatic void choose_stop(int iter_max, int converge);
    for (int k = 0; k < ITERS; k++) begin
      for (int l = 0; l < LAYER_LIMIT; l++) parity_fail[k][l] = 1'b0;
      for (int e = 0; e < EDGE_LIMIT; e++) flip[k][e] = 1'b0;
      if (k == converge + 1) begin
        parity_fail[k][0] = 1'b1;
        flip[k][0] = 1'b1;
      end
      if (k < converge || k == converge + 1) begin
        case ($urandom_range(
            3
        ))
          0: parity_fail[k][$urandom_range(layers-1)] = 1'b1;
          1: parity_fail[k][layers-1] = 1'b1;
          2: flip[k][$urandom_range(edges-1)] = 1'b1;
          default: flip[k][edges-1] = 1'b1;
        endcase
      end
    end
    expect_met     = (converge < iter_max);
    stop_iteration = expect_met ? converge : iter_max - 1;
  endfunction

  task automatic load_app();
    for (int c = 0; c < COLS; c++) begin
      for (int group = 0; group < GROUPS; group++) begin
        @(negedge clk);
        load_valid = 1'b1;
        load.col   = COL_W'(c);
        load.group = GROUP_W'(group);
        for (int k = 0; k < GROUP_LANES; k++) begin
          int lane = group * GROUP_LANES + k;
          logic [APP_W-1:0] value;
          value = (lane < z) ? APP_W'($urandom_range(254) - 127) : APP_W'($urandom);
          load.data[k] = value;
          if (lane < z) app_ref[c][lane] = value;
        end
      end
    end
    @(negedge clk);
    load_valid = 1'b0;
  endtask

  function automatic int iteration_cost();
    int cost = 0;
    for (int l = 0; l < layers; l++) cost += 2 * (layer_start[l+1] - layer_start[l]) + 5;
    return cost;
  endfunction

  function automatic int spec_cost(int iter_max);
    int cost = 0;
    for (int l = 0; l < layers; l++) cost += 2 * (layer_start[l+1] - layer_start[l]) + 8;
    return iter_max * cost + info_cols * ((z + 31) / 32 + 8);
  endfunction

  // one code block; the bound is checked when the graph and the output never stall
  task automatic run_cb(string name, int iter_max, int cols, int converge, int gaps, int ready,
                        bit check_bound, output bit passed);
    int bound;
    int cycles;
    errors        = 0;
    lane_errors   = 0;
    gap_percent   = gaps;
    ready_percent = ready;
    info_cols     = cols;
    choose_stop(iter_max, converge);
    load_app();
    clear_monitor();
    monitor_on = 1'b1;

    @(negedge clk);
    dec_start         = 1'b1;
    dec_cfg           = '0;
    dec_cfg.z         = Z_W'(z);
    dec_cfg.layers    = LAYER_W'(layers);
    dec_cfg.iter_max  = ITER_W'(iter_max);
    dec_cfg.info_cols = INFO_COL_W'(cols);
    @(negedge clk);
    dec_start = 1'b0;
    for (int c = 0; c < TIMEOUT && done_count == 0; c++) @(negedge clk);
    repeat (4) @(negedge clk);
    monitor_on = 1'b0;

    if (done_count != 1) begin
      error("no done");
      timed_out = 1'b1;
    end
    if (stop_count != 1) error($sformatf("%0d graph stops", stop_count));
    if (columns_out != info_cols) error($sformatf("%0d columns out", columns_out));
    if (writes != (stop_iteration + 1) * edges) error($sformatf("%0d write-backs", writes));
    cycles = done_cycle - start_cycle;
    bound  = (stop_iteration + 1) * iteration_cost() + info_cols + GRAPH_LATENCY + 10;
    if (check_bound && cycles > bound) error($sformatf("%0d cycles over %0d", cycles, bound));
    if (cycles > spec_cost(iter_max) && check_bound) error("over the specification's share");
    passed = (errors == 0 && lane_errors == 0);
    $display("%s %s: Z %0d, %0d layers, %0d edges, %0d of %0d iterations, stop %0b, %0d cycles%s",
             passed ? "PASS" : "FAIL", name, z, layers, edges, stop_iteration + 1, iter_max,
             expect_met, cycles, check_bound ? $sformatf(" (bound %0d)", bound) : "");
    if (timed_out) begin
      $display("0 passed, 1 failed");
      $fatal(1, "%s timed out", name);
    end
  endtask

  // cycles per iteration with the rule never met, from the iteration boundaries
  task automatic measure(string name, bit bg2, int layer_count, output bit passed);
    int period;
    table_bg(bg2, 32, layer_count);
    run_cb(name, 4, bg2 ? BG2_INFO : BG1_INFO, 4, 0, 100, 1'b1, passed);
    period = boundary_cycles[3] - boundary_cycles[2];
    $display("  %s: %0d cycles per iteration, %0d edges and %0d stall and pipeline cycles", name,
             period, edges, period - edges);
  endtask

  task automatic reset_in_decode(output bit passed);
    table_bg(1'b0, 13, 10);
    errors = 0;
    info_cols = BG1_INFO;
    choose_stop(8, 8);
    load_app();
    clear_monitor();
    @(negedge clk);
    dec_start         = 1'b1;
    dec_cfg           = '0;
    dec_cfg.z         = Z_W'(z);
    dec_cfg.layers    = LAYER_W'(layers);
    dec_cfg.iter_max  = 8;
    dec_cfg.info_cols = INFO_COL_W'(BG1_INFO);
    @(negedge clk);
    dec_start = 1'b0;
    repeat (150) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    table_bg(1'b1, 7, 6);
    run_cb("after a reset in decode", 5, BG2_INFO, 2, 10, 70, 1'b0, passed);
  endtask

  initial begin
    int passed_count;
    int failed_count;
    bit passed;
    bit bg2;
    int layer_count;
    int iter_max;
    int sizes[];

    passed_count = 0;
    failed_count = 0;
    sizes = '{2, 3, 5, 7, 9, 11, 13, 15, 16, 20, 26, 30, 32};

    void'($urandom(SEED));
    rst_n         = 1'b0;
    dec_start     = 1'b0;
    dec_cfg       = '0;
    load_valid    = 1'b0;
    load          = '0;
    monitor_on    = 1'b0;
    timed_out     = 1'b0;
    gap_percent   = 0;
    ready_percent = 100;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // stall figures of the base graphs
    measure("BG1 46 layers", 1'b0, 46, passed);
    if (passed) passed_count++;
    else failed_count++;
    measure("BG1 5 layers", 1'b0, 5, passed);
    if (passed) passed_count++;
    else failed_count++;
    measure("BG2 42 layers", 1'b1, 42, passed);
    if (passed) passed_count++;
    else failed_count++;

    // the longest wait on every layer meets the bound
    foreach (sizes[k]) begin
      if (k % 4 != 0) continue;
      table_chain(sizes[k], 4 + k, (k < 9) ? 1 + 2 * k : DEGREE_MAX);
      run_cb("chained layers", 3, 4, 3, 0, 100, 1'b1, passed);
      if (passed) passed_count++;
      else failed_count++;
    end

    // base graphs at every size, stop rule at each boundary
    foreach (sizes[k]) begin
      bg2 = k[0];
      layer_count = 4 + $urandom_range(bg2 ? 38 : 42);
      iter_max = 1 + $urandom_range(5);
      table_bg(bg2, sizes[k], layer_count);
      run_cb(bg2 ? "BG2" : "BG1", iter_max, 1 + $urandom_range(bg2 ? BG2_INFO - 1 : BG1_INFO - 1),
             $urandom_range(iter_max), 20, 60, 1'b0, passed);
      if (passed) passed_count++;
      else failed_count++;
    end

    // random layers, many hazards, slow output
    for (int k = 0; k < 12; k++) begin
      iter_max = 1 + $urandom_range(6);
      table_random(sizes[$urandom_range(sizes.size()-1)], 4 + $urandom_range(10),
                   (k % 4 == 1) ? 24 + $urandom_range(COLS - 24) : 4 + $urandom_range(20),
                   (k % 3 == 0) ? 3 : 19);
      run_cb("random layers", iter_max, 1 + $urandom_range(BG1_INFO - 1), $urandom_range(iter_max),
             (k % 2) * 30, (k % 4 == 3) ? 10 : 80, 1'b0, passed);
      if (passed) passed_count++;
      else failed_count++;
    end

    // writes of the next iteration dropped at the stop
    for (int k = 0; k < 4; k++) begin
      table_disjoint(sizes[3*k], 4 + k, 2 + k);
      run_cb("dropped writes", 6, 4, k, 0, 100, 1'b1, passed);
      if (dropped == 0) begin
        $display("  no write was dropped");
        passed = 1'b0;
      end
      if (passed) passed_count++;
      else failed_count++;
    end

    // first-iteration stop and the iteration limit
    table_bg(1'b0, 32, 46);
    run_cb("stop after one iteration", 8, BG1_INFO, 0, 0, 100, 1'b1, passed);
    if (passed) passed_count++;
    else failed_count++;
    table_bg(1'b1, 10, 4);
    run_cb("limit of one iteration", 1, 1, 1, 0, 100, 1'b1, passed);
    if (passed) passed_count++;
    else failed_count++;

    reset_in_decode(passed);
    if (passed) passed_count++;
    else failed_count++;

    $display("%0d passed, %0d failed", passed_count, failed_count);
    $finish;
  end

endmodule
