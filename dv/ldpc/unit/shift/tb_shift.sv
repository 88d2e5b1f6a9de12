module tb_shift;
  import sop_ldpc_pkg::*;

  parameter int VECTORS = 20000;
  parameter int SEED = 1;

  localparam int SHOWN = 10;
  localparam int SIZE_COUNT = 51;
  localparam int VALID_PERCENT = 75;

  typedef logic [LANES-1:0][APP_W-1:0] vector_t;

  typedef struct {
    logic reset;
    logic valid;
    int   z;
    int   delta;
  } step_t;

  logic              clk;
  logic              rst_n;
  logic              valid;
  logic    [Z_W-1:0] z;
  logic    [Z_W-1:0] delta;
  vector_t           data;
  logic              out_valid;
  vector_t           out_data;

  // expected output, one entry per pipeline stage of the unit
  logic              expected_valid[SHIFT_LATENCY];
  vector_t           expected_data [SHIFT_LATENCY];
  int                expected_z    [SHIFT_LATENCY];
  int                expected_delta[SHIFT_LATENCY];

  int                sizes         [            $];
  step_t             plan          [            $];
  int                passed = 0;
  int                failed = 0;

  sop_ldpc_shift dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(valid),
      .i_z    (z),
      .i_delta(delta),
      .i_data (data),
      .o_valid(out_valid),
      .o_data (out_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic vector_t reference(vector_t value, int size, int amount);
    logic    [APP_W-1:0] source      [LANES];
    vector_t             result = '0;
    for (int i = 0; i < LANES; i++) source[i] = value[i];
    for (int i = 0; i < size; i++) result[i] = source[(i+amount)%size];
    return result;
  endfunction

  function automatic vector_t random_vector();
    vector_t result;
    for (int i = 0; i < LANES; i++) result[i] = APP_W'($urandom);
    return result;
  endfunction

  task automatic fail(string message);
    failed++;
    if (failed <= SHOWN) $display("%0t: %s", $time, message);
  endtask

  // lifting sizes of 3GPP TS 38.212 Table 5.3.2-1, written by py3gpp into the file given
  task automatic read_sizes();
    string path;
    int    file;
    int    size;
    int    count = 0;

    if (!$value$plusargs("sizes=%s", path)) begin
      fail("no +sizes=<file> given");
      return;
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(
        file, "%d", size
    ) == 1) begin
      count++;
      if (size < 2 || size >= (1 << Z_W)) fail($sformatf("lifting size %0d out of range", size));
      else if (size <= LANES) sizes.push_back(size);
    end
    $fclose(file);
    if (count != SIZE_COUNT)
      fail($sformatf("%0d lifting sizes read, expected %0d", count, SIZE_COUNT));
    if (sizes.size() == 0) fail("no lifting size fits the lanes");
  endtask

  // one cycle: check the output of this cycle, apply the inputs, advance the expected pipeline
  task automatic apply(step_t step);
    int last = SHIFT_LATENCY - 1;

    @(negedge clk);
    if (out_valid !== expected_valid[last]) begin
      fail($sformatf("o_valid %b, expected %b", out_valid, expected_valid[last]));
    end else if (expected_valid[last]) begin
      if (out_data === expected_data[last]) begin
        passed++;
      end else begin
        for (int i = 0; i < LANES; i++) begin
          if (out_data[i] !== expected_data[last][i]) begin
            fail($sformatf(
                 "z %0d delta %0d lane %0d: got %02h, expected %02h",
                 expected_z[last],
                 expected_delta[last],
                 i,
                 out_data[i],
                 expected_data[last][i]
                 ));
            break;
          end
        end
      end
    end

    rst_n = !step.reset;
    valid = step.valid;
    z     = Z_W'(step.z);
    delta = Z_W'(step.delta);
    data  = random_vector();

    for (int stage = last; stage > 0; stage--) begin
      expected_valid[stage] = !step.reset && expected_valid[stage-1];
      expected_data[stage]  = expected_data[stage-1];
      expected_z[stage]     = expected_z[stage-1];
      expected_delta[stage] = expected_delta[stage-1];
    end
    expected_valid[0] = !step.reset && step.valid;
    expected_data[0]  = step.valid ? reference(data, step.z, step.delta) : '0;
    expected_z[0]     = step.z;
    expected_delta[0] = step.delta;
  endtask

  // idle cycles carry random sizes and shifts
  function automatic void plan_idle(int cycles, logic reset);
    repeat (cycles) begin
      plan.push_back('{reset, 1'b0, $urandom_range(0, (1 << Z_W) - 1),
                     $urandom_range(0, (1 << Z_W) - 1)});
    end
  endfunction

  // every lifting size with every shift, back to back
  function automatic void plan_sweep();
    foreach (sizes[index]) begin
      for (int amount = 0; amount < sizes[index]; amount++) begin
        plan.push_back('{1'b0, 1'b1, sizes[index], amount});
      end
    end
    plan_idle(SHIFT_LATENCY, 1'b0);
  endfunction

  // random sizes changing every vector and random gaps, with a reset in mid-traffic that drops
  // the vectors in flight and is followed at once by a vector in the first cycle after it
  function automatic void plan_random();
    int previous = 0;
    int size;

    for (int vector = 0; vector < VECTORS; vector++) begin
      logic reset = vector == VECTORS / 2;

      if (vector != VECTORS / 2 + 1 && $urandom_range(0, 99) >= VALID_PERCENT) begin
        plan_idle($urandom_range(1, 3), 1'b0);
      end
      do begin
        size = sizes[$urandom_range(0, sizes.size()-1)];
      end while (size == previous && sizes.size() > 1);
      previous = size;
      plan.push_back('{reset, 1'b1, size, $urandom_range(0, size - 1)});
    end
    plan_idle(SHIFT_LATENCY, 1'b0);
  endfunction

  initial begin
    void'($urandom(SEED));
    for (int stage = 0; stage < SHIFT_LATENCY; stage++) begin
      expected_valid[stage] = 1'b0;
      expected_data[stage]  = '0;
      expected_z[stage]     = 0;
      expected_delta[stage] = 0;
    end
    rst_n = 1'b0;
    valid = 1'b0;
    z     = '0;
    delta = '0;
    data  = '0;
    read_sizes();

    plan_idle(3, 1'b1);
    if (sizes.size() > 0) begin
      plan_sweep();
      plan_random();
    end
    foreach (plan[index]) apply(plan[index]);

    $display("lanes %0d: %0d sizes up to %0d, %0d cycles", LANES, sizes.size(),
             sizes.size() > 0 ? sizes[$] : 0, plan.size());
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
