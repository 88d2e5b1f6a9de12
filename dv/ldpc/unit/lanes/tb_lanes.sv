module tb_lanes;
  import sop_ldpc_pkg::*;
  import tb_lanes_ref_pkg::*;

  localparam int CODE_BLOCKS = 120;
  localparam int SHOWN = 12;
  localparam int CYCLE_LIMIT = 40000;
  localparam int LAYERS_IN_FLIGHT = 3;

  typedef enum int {
    APP_UNIFORM,
    APP_SATURATED,
    APP_SMALL,
    APP_NEAR_CAP,
    APP_EQUAL,
    APP_V2C_TIE,
    APP_MODES
  } app_mode_e;

  // class members are set and read through handles, which the lint does not trace
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off DECLFILENAME */

  // one layer of one iteration, from its first issue to its last write
  class layer_run;
    int        layer;
    int        degree;
    int        base;
    bit        iter0;
    bit        abandoned;
    int        slot;
    app_mode_e mode;
    int        tie_mag;
    int        issued;
    int        visited;
    int        written;
    int        v_last;
    int        last_w;
    layer_calc calc;

    function new(int layer_value, int degree_value, int base_value, bit iter0_value,
                 bit abandoned_value, int z);
      layer = layer_value;
      degree = degree_value;
      base = base_value;
      iter0 = iter0_value;
      abandoned = abandoned_value;
      slot = -1;
      mode = app_mode_e'($urandom_range(APP_MODES - 1));
      tie_mag = int'($urandom_range(MAG_CAP + 2));
      issued = 0;
      visited = 0;
      written = 0;
      v_last = -1;
      last_w = -1;
      calc = new(degree, z);
    endfunction

    function bit finished(int cycle);
      return last_w >= 0 && cycle >= last_w;
    endfunction
  endclass

  class issued_edge;
    int       cycle;
    layer_run run;
    int       pos;

    function new(int cycle_value, layer_run run_value, int pos_value);
      cycle = cycle_value;
      run   = run_value;
      pos   = pos_value;
    endfunction
  endclass

  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDSIGNAL */

  logic                               clk;
  logic                               rst_n;
  logic                               start;
  logic        [  Z_W-1:0]            z;
  logic                               issue_valid;
  lane_issue_t                        issue;
  logic        [LANES-1:0][APP_W-1:0] app;
  logic                               write_valid;
  lane_write_t                        write;
  logic        [LANES-1:0][APP_W-1:0] app_new;
  logic                               parity_valid;
  logic                               parity_ok;
  logic                               flip_valid;
  logic                               flip;

  sop_ldpc_lanes dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_start       (start),
      .i_z           (z),
      .i_issue_valid (issue_valid),
      .i_issue       (issue),
      .i_app         (app),
      .i_write_valid (write_valid),
      .i_write       (write),
      .o_app_new     (app_new),
      .o_parity_valid(parity_valid),
      .o_parity_ok   (parity_ok),
      .o_flip_valid  (flip_valid),
      .o_flip        (flip)
  );

  lanes_model model = new();

  int         cycle;
  int         passed;
  int         failed;
  int         errors;
  int         shown;

  // schedule of the current code block
  layer_run   plan                  [$];
  layer_run   in_flight             [$];
  layer_run   write_order           [$];
  issued_edge pipe                  [$];
  int         parity_cycle          [$];
  bit         parity_want           [$];
  issued_edge write_check           [$];
  int         z_value;
  int         next_slot;
  int         issue_percent;
  int         write_percent;
  int         write_hold;
  int         prev_last_issue;
  int         cut_cycle;

  // coverage of the cases the test must reach
  int         cover_two_writing;
  int         cover_back_to_back_3;
  int         cover_back_to_back_19;
  int         cover_earliest_write;
  int         cover_v2c_saturated;
  int         cover_app_saturated;
  int         cover_clamped;
  int         cover_tie;
  int         cover_parity_fail;
  int         cover_parity_pass;
  int         cover_flip;
  int         cover_no_flip;
  int         cover_held_restart;
  int         cover_partial_restart;
  int         cover_record_deferred;
  int         cover_third_result;

  function automatic int pick(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic void report(string text);
    errors++;
    if (shown < SHOWN) begin
      shown++;
      $display("cycle %0d: %s", cycle, text);
    end
  endfunction

  // APP values of one edge at V, lanes from Z up carry 0 as the shifter drives them
  function automatic void make_app(layer_run run, int index, output int values[LANES]);
    int sign;
    for (int lane = 0; lane < LANES; lane++) begin
      sign = $urandom_range(1) != 0 ? -1 : 1;
      case (run.mode)
        APP_SATURATED: values[lane] = sign * pick(APP_MAX - 3, APP_MAX);
        APP_SMALL: values[lane] = pick(-3, 3);
        APP_NEAR_CAP: values[lane] = sign * pick(MAG_CAP - 2, MAG_CAP + 2);
        APP_EQUAL: values[lane] = sign * run.tie_mag;
        APP_V2C_TIE:
        values[lane] = sat_app(model.c2v_old(index, lane, run.iter0) + sign * run.tie_mag);
        default: values[lane] = pick(-APP_MAX, APP_MAX);
      endcase
      if (lane >= z_value) begin
        values[lane] = 0;
      end
    end
  endfunction

  function automatic int count_unfinished(int now);
    int count;
    count = 0;
    foreach (in_flight[k]) begin
      if (!in_flight[k].finished(now)) begin
        count++;
      end
    end
    return count;
  endfunction

  // outputs of this cycle against the reference
  function automatic void check_outputs();
    issued_edge expected;
    bit         want_flip;
    int         got;

    if (parity_cycle.size() > 0 && parity_cycle[0] == cycle) begin
      void'(parity_cycle.pop_front());
      if (!parity_valid) begin
        report("parity result missing");
      end else if (parity_ok !== parity_want[0]) begin
        report($sformatf("parity ok %0b, expected %0b", parity_ok, parity_want[0]));
      end
      void'(parity_want.pop_front());
    end else if (parity_valid !== 1'b0) begin
      report("parity result without a finished layer");
    end

    if (write_check.size() > 0 && write_check[0].cycle == cycle) begin
      expected  = write_check.pop_front();
      want_flip = expected.run.calc.flip[expected.pos];
      if (!flip_valid) begin
        report("flip result missing");
      end else if (flip !== want_flip) begin
        report($sformatf(
               "layer %0d pos %0d: flip %0b, expected %0b",
               expected.run.layer,
               expected.pos,
               flip,
               want_flip
               ));
      end
      for (int lane = 0; lane < LANES; lane++) begin
        got = int'($signed(app_new[lane]));
        if (got != expected.run.calc.app_new[expected.pos][lane]) begin
          report($sformatf(
                 "layer %0d pos %0d lane %0d: APP %0d, expected %0d",
                 expected.run.layer,
                 expected.pos,
                 lane,
                 got,
                 expected.run.calc.app_new[expected.pos][lane]
                 ));
        end
      end
    end else if (flip_valid !== 1'b0) begin
      report("flip result without a write");
    end
  endfunction

  // APP vector of the edge issued three cycles ago
  function automatic void drive_app();
    issued_edge edge_at_v;
    layer_run   run;
    int         values    [LANES];

    for (int lane = 0; lane < LANES; lane++) begin
      app[lane] = APP_W'($urandom);
    end
    if (pipe.size() == 0 || pipe[0].cycle != cycle - ISSUE_TO_APP) begin
      return;
    end
    edge_at_v = pipe.pop_front();
    run = edge_at_v.run;
    make_app(run, run.base + edge_at_v.pos, values);
    for (int lane = 0; lane < LANES; lane++) begin
      app[lane] = APP_W'(values[lane]);
    end
    model.visit(run.calc, edge_at_v.pos, run.base + edge_at_v.pos, run.iter0, values);
    run.visited++;
    if (run.visited == run.degree) begin
      run.calc.finish();
      run.v_last = cycle;
      parity_cycle.push_back(cycle + 1);
      parity_want.push_back(run.calc.parity_ok);
      if (run.calc.parity_ok) cover_parity_pass++;
      else cover_parity_fail++;
      if (run.calc.v2c_saturated) cover_v2c_saturated++;
      if (run.calc.app_new_saturated) cover_app_saturated++;
      if (run.calc.clamped) cover_clamped++;
      if (run.calc.tie) cover_tie++;
    end
  endfunction

  // phase 2 of the oldest layer whose phase 1 has ended
  function automatic void drive_write();
    layer_run   run;
    issued_edge check;

    write_valid = 1'b0;
    write = '0;
    if (write_hold > 0) begin
      write_hold--;
      return;
    end
    if (write_order.size() == 0) begin
      return;
    end
    run = write_order[0];
    if (run.v_last < 0 || cycle < run.v_last + 1 || pick(1, 100) > write_percent) begin
      return;
    end
    if (run.written == 0 && cycle == run.v_last + 1) begin
      cover_earliest_write++;
    end

    write_valid = 1'b1;
    write.slot = 2'(run.slot);
    write.index = EDGE_W'(run.base + run.written);
    write.layer = LAYER_W'(run.layer);
    write.pos = POS_W'(run.written);
    write.first = run.written == 0;
    write.last = run.written == run.degree - 1;
    check = new(cycle + WRITE_TO_APP, run, run.written);
    write_check.push_back(check);
    model.commit(run.calc, run.written, run.base + run.written);
    if (run.calc.flip[run.written]) cover_flip++;
    else cover_no_flip++;
    run.written++;
    if (run.written == run.degree) begin
      run.last_w = cycle + WRITE_TO_APP;
      void'(write_order.pop_front());
      // a long pause now and then lets three layers pile up
      if (pick(1, 8) == 1) begin
        write_hold = pick(5, 40);
      end
    end
  endfunction

  // phase 1 issue, a new layer only while fewer than three are in flight
  function automatic void drive_issue();
    layer_run   run;
    issued_edge entry;
    int         busy;

    issue_valid = 1'b0;
    issue = '0;
    if (plan.size() == 0 || cycle >= cut_cycle) begin
      return;
    end
    run = plan[0];
    if (pick(1, 100) > issue_percent) begin
      return;
    end
    if (run.issued == 0) begin
      for (int k = in_flight.size() - 1; k >= 0; k--) begin
        if (in_flight[k].finished(cycle)) begin
          in_flight.delete(k);
        end
      end
      busy = count_unfinished(cycle);
      if (busy >= LAYERS_IN_FLIGHT) begin
        return;
      end
      if (busy == 2 && in_flight[0].v_last >= 0 && in_flight[1].v_last >= 0) begin
        cover_two_writing++;
      end
      if (prev_last_issue == cycle - 1) begin
        if (run.degree == 3) cover_back_to_back_3++;
        if (run.degree == DEGREE_MAX) cover_back_to_back_19++;
      end
      run.slot  = next_slot;
      next_slot = (next_slot + 1) % LAYERS_IN_FLIGHT;
      in_flight.push_back(run);
    end

    issue_valid = 1'b1;
    issue.slot = 2'(run.slot);
    issue.index = EDGE_W'(run.base + run.issued);
    issue.layer = LAYER_W'(run.layer);
    issue.pos = POS_W'(run.issued);
    issue.first = run.issued == 0;
    issue.last = run.issued == run.degree - 1;
    issue.iter0 = run.iter0;
    entry = new(cycle, run, run.issued);
    pipe.push_back(entry);
    run.issued++;
    if (run.issued == run.degree) begin
      prev_last_issue = cycle;
      void'(plan.pop_front());
    end
  endfunction

  // graph, iterations and pace of one code block
  function automatic void plan_block(int block);
    bit       abandon;
    int       layers;
    int       degrees    [LAYERS_MAX];
    int       bases      [LAYERS_MAX];
    int       iterations;
    int       total;
    int       shape;
    int       tail;
    int       layer;
    layer_run run;
    string    note;

    shape  = block % 4;
    layers = pick(4, 8);
    total  = 0;
    for (int k = 0; k < layers; k++) begin
      case (shape)
        0: degrees[k] = pick(3, DEGREE_MAX);
        1: degrees[k] = (k % 2 == 0) ? 3 : DEGREE_MAX;
        2: degrees[k] = pick(0, 1) != 0 ? 3 : pick(3, 6);
        default: degrees[k] = pick(DEGREE_MAX - 2, DEGREE_MAX);
      endcase
      bases[k] = total;
      total += degrees[k];
    end

    case (block % 3)
      0: z_value = LANES;
      1: z_value = pick(2, LANES);
      default: z_value = pick(2, 8);
    endcase
    case (block % 5)
      0: begin
        issue_percent = 100;
        write_percent = 100;
      end
      1: begin
        issue_percent = 100;
        write_percent = 40;
      end
      2: begin
        issue_percent = 70;
        write_percent = 80;
      end
      3: begin
        issue_percent = 100;
        write_percent = 15;
      end
      default: begin
        issue_percent = 50;
        write_percent = 50;
      end
    endcase

    iterations = pick(1, 4);
    abandon = block % 2 == 1;
    for (int iteration = 0; iteration < iterations; iteration++) begin
      for (int k = 0; k < layers; k++) begin
        run = new(k, degrees[k], bases[k], iteration == 0, 1'b0, z_value);
        plan.push_back(run);
        write_order.push_back(run);
      end
    end

    // speculative edges of the next iteration, issued until the stop decision and never written
    tail  = abandon ? pick(1, degrees[0] + degrees[1] + 2) : 0;
    note  = abandon ? ", abandoned tail" : "";
    layer = 0;
    while (tail > 0) begin
      run = new(layer, degrees[layer], bases[layer], iterations == 0, 1'b1, z_value);
      plan.push_back(run);
      tail -= degrees[layer];
      layer++;
    end
    $display("block %0d: %0d layers, %0d edges, %0d iterations, Z %0d, issue %0d%%, write %0d%%%s",
             block, layers, total, iterations, z_value, issue_percent, write_percent, note);
  endfunction

  task automatic tick();
    @(negedge clk);
    cycle++;
    if ((dut.write_d1_valid_r && !dut.record_done_r && dut.record_read) === 1'b1) begin
      cover_record_deferred++;
    end
    if (dut.head_full_r && dut.queued_full_r && dut.track_full_r) begin
      cover_third_result++;
    end
  endtask

  // runs one code block to its last write, then lets the abandoned edges leave the pipe
  task automatic run_block(int block);
    int idle;
    int errors_before;


    errors_before = errors;
    plan.delete();
    in_flight.delete();
    write_order.delete();
    next_slot = 0;
    write_hold = 0;
    prev_last_issue = -10;
    cut_cycle = 1 << 30;
    model.clear();
    plan_block(block);


    tick();
    z = Z_W'(z_value);
    start = 1'b1;
    if (dut.track_full_r || dut.queued_full_r || dut.head_full_r) begin
      cover_held_restart++;
    end
    tick();
    start = 1'b0;

    idle  = 0;
    while (plan.size() > 0 || write_order.size() > 0 || pipe.size() > 0
        || parity_cycle.size() > 0 || write_check.size() > 0) begin
      check_outputs();
      drive_app();
      drive_write();
      // the stop decision comes after the last write of the last iteration
      if (write_order.size() == 0 && cut_cycle > cycle && write_check.size() > 0) begin
        cut_cycle = write_check[write_check.size()-1].cycle;
      end
      if (write_order.size() == 0 && write_check.size() == 0) begin
        cut_cycle = cycle;
      end
      if (plan.size() > 0 && cycle >= cut_cycle) begin
        // a partly issued layer is dropped with the rest of the plan
        if (plan[0].issued > 0) begin
          cover_partial_restart++;
        end
        plan.delete();
      end
      drive_issue();
      tick();
      idle++;
      if (idle > CYCLE_LIMIT) begin
        report("code block did not finish");
        break;
      end
    end

    // a few idle cycles, then the next block restarts the lanes
    for (int k = 0; k < pick(1, 4); k++) begin
      check_outputs();
      drive_app();
      issue_valid = 1'b0;
      write_valid = 1'b0;
      tick();
    end


    if (errors == errors_before) begin
      passed++;
    end else begin
      failed++;
      $display("block %0d failed", block);
    end
  endtask

  task automatic check_cover(string name, int count);
    if (count > 0) begin
      passed++;
      $display("cover %-46s %0d", name, count);
    end else begin
      failed++;
      $display("cover %-46s never reached", name);
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    rst_n = 1'b0;
    start = 1'b0;
    z = Z_W'(LANES);
    issue_valid = 1'b0;
    issue = '0;
    write_valid = 1'b0;
    write = '0;
    app = '0;
    cycle = 0;
    passed = 0;
    failed = 0;
    errors = 0;
    shown = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int block = 0; block < CODE_BLOCKS; block++) begin
      run_block(block);
    end

    check_cover("layer start while two layers write", cover_two_writing);
    check_cover("back-to-back layers of degree 3", cover_back_to_back_3);
    check_cover("back-to-back layers of degree 19", cover_back_to_back_19);
    check_cover("first write at V_last + 1", cover_earliest_write);
    check_cover("V2C saturated", cover_v2c_saturated);
    check_cover("APP_new saturated", cover_app_saturated);
    check_cover("magnitude clamped", cover_clamped);
    check_cover("equal min1 and min2", cover_tie);
    check_cover("parity check held", cover_parity_pass);
    check_cover("parity check failed", cover_parity_fail);
    check_cover("edge with a flip", cover_flip);
    check_cover("edge without a flip", cover_no_flip);
    check_cover("restart with a finished abandoned layer", cover_held_restart);
    check_cover("restart after a partly issued layer", cover_partial_restart);
    check_cover("record write deferred by a read", cover_record_deferred);
    check_cover("three finished layers held", cover_third_result);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "lanes unit test failed");
    end
    $finish;
  end

endmodule
