module sop_select_net #(
    parameter int L = 8,
    parameter int METRIC_W = 12,
    // bit s set: register after stage s (the last stage is the compare-select)
    parameter logic [31:0] PIPE_AFTER = '0,
    localparam int INDEX_W = $clog2(2 * L),
    localparam int PAIR_W = $clog2(L)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                         i_valid,
    input logic [2*L-1:0]               i_dead,
    input logic [2*L-1:0][METRIC_W-1:0] i_metric,
    input logic [2*L-1:0][ INDEX_W-1:0] i_index,

    output logic                       o_valid,
    output logic [L-1:0]               o_dead,
    output logic [L-1:0][METRIC_W-1:0] o_metric,
    output logic [L-1:0][ INDEX_W-1:0] o_index,
    output logic [L-1:0][  PAIR_W-1:0] o_pair
);

  localparam int LOG_L = $clog2(L);
  localparam int SORT_STAGES = ((LOG_L * (LOG_L + 1)) >> 1) - 1;
  localparam int NUM_STAGES = SORT_STAGES + 1;

  typedef struct packed {
    logic                dead;
    logic [METRIC_W-1:0] metric;
    logic [INDEX_W-1:0]  index;
  } key_t;

  typedef struct packed {
    key_t              key;
    logic [PAIR_W-1:0] pair;
  } element_t;

  localparam int KEY_W = 1 + METRIC_W + INDEX_W;

  // a ripple of bit compares maps to fewer cells than the subtractor behind a >
  // operator, and the stages have the slack for its depth
  function automatic logic key_greater(logic [KEY_W-1:0] a, logic [KEY_W-1:0] b);
    logic greater;
    greater = 1'b0;
    for (int i = 0; i < KEY_W; i++) begin
      greater = (a[i] != b[i]) ? a[i] : greater;
    end
    return greater;
  endfunction

  // bitonic merge step of sort stage s, as log2 of block size and span
  function automatic int stage_block_log(int stage);
    int count;
    int result;
    count  = 0;
    result = 0;
    for (int block_log = 2; block_log <= LOG_L; block_log++) begin
      for (int span_log = block_log - 1; span_log >= 0; span_log--) begin
        if (count == stage) begin
          result = block_log;
        end
        count++;
      end
    end
    return result;
  endfunction

  function automatic int stage_span_log(int stage);
    int count;
    int result;
    count  = 0;
    result = 0;
    for (int block_log = 2; block_log <= LOG_L; block_log++) begin
      for (int span_log = block_log - 1; span_log >= 0; span_log--) begin
        if (count == stage) begin
          result = span_log;
        end
        count++;
      end
    end
    return result;
  endfunction

  element_t [2*L-1:0] stage_data[SORT_STAGES+1];
  logic stage_valid[NUM_STAGES+1];
  element_t [L-1:0] kept;
  element_t [L-1:0] kept_out;

  // entry wiring
  // The missing first stage would have put every other pair in descending
  // order, so those pairs enter with the larger (charged) child first.
  // Every element carries its input pair as a constant, which synthesis
  // reduces to the bits that the stages have mixed so far.
  for (genvar p = 0; p < L; p++) begin : g_entry
    localparam bit UPPER_HALF = (p >= L / 2);
    localparam int PAIR_IN_HALF = p % (L / 2);
    localparam bit PAIR_DESCENDING = ((PAIR_IN_HALF % 2) == 1) ^ UPPER_HALF;
    localparam int FIRST = PAIR_DESCENDING ? 2 * p + 1 : 2 * p;
    localparam int SECOND = PAIR_DESCENDING ? 2 * p : 2 * p + 1;

    assign stage_data[0][2*p] = {{i_dead[FIRST], i_metric[FIRST], i_index[FIRST]}, PAIR_W'(p)};
    assign stage_data[0][2*p+1] = {{i_dead[SECOND], i_metric[SECOND], i_index[SECOND]}, PAIR_W'(p)};
  end

  assign stage_valid[0] = i_valid;

  // half sorters, lower half ascending and upper half descending
  for (genvar s = 0; s < SORT_STAGES; s++) begin : g_stage
    localparam int BLOCK = 1 << stage_block_log(s);
    localparam int SPAN = 1 << stage_span_log(s);

    element_t [2*L-1:0] result;

    for (genvar h = 0; h < 2; h++) begin : g_half
      for (genvar i = 0; i < L; i++) begin : g_cell
        if ((i & SPAN) == 0) begin : g_cas
          localparam bit ASCENDING = ((i & BLOCK) == 0) ^ (h == 1);
          localparam int FIRST = h * L + i;
          localparam int SECOND = h * L + i + SPAN;

          logic swap;

          assign swap = ASCENDING ? key_greater(
              stage_data[s][FIRST].key, stage_data[s][SECOND].key
          ) : key_greater(
              stage_data[s][SECOND].key, stage_data[s][FIRST].key
          );
          assign result[FIRST] = swap ? stage_data[s][SECOND] : stage_data[s][FIRST];
          assign result[SECOND] = swap ? stage_data[s][FIRST] : stage_data[s][SECOND];
        end
      end
    end

    if (PIPE_AFTER[s]) begin : g_reg
      element_t [2*L-1:0] result_r;
      logic valid_r;

      always_ff @(posedge i_clk) begin
        result_r <= result;
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          valid_r <= 1'b0;
        end else begin
          valid_r <= stage_valid[s];
        end
      end

      assign stage_data[s+1]  = result_r;
      assign stage_valid[s+1] = valid_r;
    end else begin : g_wire
      assign stage_data[s+1]  = result;
      assign stage_valid[s+1] = stage_valid[s];
    end
  end

  // compare-select of the two halves
  for (genvar i = 0; i < L; i++) begin : g_select
    assign kept[i] = key_greater(
        stage_data[SORT_STAGES][i].key, stage_data[SORT_STAGES][L+i].key
    ) ? stage_data[SORT_STAGES][L+i] : stage_data[SORT_STAGES][i];
  end

  if (PIPE_AFTER[SORT_STAGES]) begin : g_out_reg
    element_t [L-1:0] kept_r;
    logic valid_r;

    always_ff @(posedge i_clk) begin
      kept_r <= kept;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r <= 1'b0;
      end else begin
        valid_r <= stage_valid[SORT_STAGES];
      end
    end

    assign kept_out = kept_r;
    assign stage_valid[NUM_STAGES] = valid_r;
  end else begin : g_out_wire
    assign kept_out = kept;
    assign stage_valid[NUM_STAGES] = stage_valid[SORT_STAGES];
  end

  for (genvar i = 0; i < L; i++) begin : g_out
    assign o_dead[i]   = kept_out[i].key.dead;
    assign o_metric[i] = kept_out[i].key.metric;
    assign o_index[i]  = kept_out[i].key.index;
    assign o_pair[i]   = kept_out[i].pair;
  end

  assign o_valid = stage_valid[NUM_STAGES];

`ifndef SYNTHESIS
  localparam int LATENCY = $countones(PIPE_AFTER[NUM_STAGES-1:0]);

  element_t [2*L-1:0] check_in;
  element_t [2*L-1:0] check_in_delayed;
  logic pairs_ordered;
  logic kept_smallest;
  logic kept_from_inputs;

  for (genvar c = 0; c < 2 * L; c++) begin : g_check_in
    assign check_in[c] = {{i_dead[c], i_metric[c], i_index[c]}, PAIR_W'(c / 2)};
  end

  if (LATENCY == 0) begin : g_check_now
    assign check_in_delayed = check_in;
  end else begin : g_check_delay
    element_t [2*L-1:0] history_r[LATENCY];

    always_ff @(posedge i_clk) begin
      history_r[0] <= check_in;
      for (int d = 1; d < LATENCY; d++) begin
        history_r[d] <= history_r[d-1];
      end
    end

    assign check_in_delayed = history_r[LATENCY-1];
  end

  // every sibling pair enters in key order
  always_comb begin
    pairs_ordered = 1'b1;
    for (int p = 0; p < L; p++) begin
      if (check_in[2*p].key > check_in[2*p+1].key) begin
        pairs_ordered = 1'b0;
      end
    end
  end

  // for every input key x, the kept keys at or below x number
  // min(inputs at or below x, L), and the kept elements are a sub-multiset
  // of the inputs
  always_comb begin
    int inputs_at_or_below;
    int kept_at_or_below;
    int same_kept;
    int same_inputs;
    kept_smallest = 1'b1;
    kept_from_inputs = 1'b1;
    for (int x = 0; x < 2 * L; x++) begin
      inputs_at_or_below = 0;
      kept_at_or_below   = 0;
      for (int c = 0; c < 2 * L; c++) begin
        if (!(check_in_delayed[c].key > check_in_delayed[x].key)) begin
          inputs_at_or_below++;
        end
      end
      for (int k = 0; k < L; k++) begin
        if (!(kept_out[k].key > check_in_delayed[x].key)) begin
          kept_at_or_below++;
        end
      end
      if (kept_at_or_below != ((inputs_at_or_below < L) ? inputs_at_or_below : L)) begin
        kept_smallest = 1'b0;
      end
    end
    for (int k = 0; k < L; k++) begin
      same_kept   = 0;
      same_inputs = 0;
      for (int m = 0; m < L; m++) begin
        if (kept_out[m] == kept_out[k]) begin
          same_kept++;
        end
      end
      for (int c = 0; c < 2 * L; c++) begin
        if (check_in_delayed[c] == kept_out[k]) begin
          same_inputs++;
        end
      end
      if (same_kept > same_inputs) begin
        kept_from_inputs = 1'b0;
      end
    end
  end

  input_pairs_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> pairs_ordered);

  output_smallest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> kept_smallest);

  output_from_inputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> kept_from_inputs);
`endif

endmodule
