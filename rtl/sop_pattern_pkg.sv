package sop_pattern_pkg;
  import sop_pkg::*;

  // reliability rank and eligibility bounds
  localparam int RANK_W = LEAF_W;
  localparam int BOUND_W = LEAF_W + 1;

  // 32 sub-blocks of N/32 positions
  localparam int BLOCKS = 32;
  localparam int BLOCK_W = 5;
  localparam int OFFSET_W = 4;
  localparam int SHIFT_W = 3;

  // reliability walk, four entries a cycle from either end
  localparam int WALK_LANES = 4;
  localparam int WALK_LANE_W = 2;
  localparam int WALK_W = 7;
  localparam int WALK_COUNT_W = 3;
  localparam int REMAIN_W = LEAF_W;

  // pi filter, two table entries a cycle
  localparam int FILTER_LANES = 2;
  localparam int FILTER_STEPS = KC_MAX / FILTER_LANES;
  localparam int FILTER_W = 7;
  localparam int FILTER_LANE_W = 1;

  // pi table, eight 8-bit entries a word and one region per buffer
  localparam int PI_W = 8;
  localparam int GROUP = 8;
  localparam int GROUP_W = 3;
  localparam int PI_WORDS = (KC_MAX + GROUP - 1) / GROUP;
  localparam int PI_WORD_W = 5;
  localparam int PI_DEPTH = NUM_BUFS * PI_WORDS;
  localparam int PI_ADDR_W = 6;

  typedef enum logic [1:0] {
    SETUP_IDLE = 2'd0,
    SETUP_PREP = 2'd1,
    SETUP_RUN  = 2'd2
  } setup_state_e;

  // pi word read in the previous cycle
  typedef enum logic [1:0] {
    FETCH_NONE  = 2'd0,
    FETCH_FIRST = 2'd1,
    FETCH_NEXT  = 2'd2
  } fetch_e;

  // per-buffer state kept from setup for the decode stream
  typedef struct packed {
    logic [N_LOG_W-1:0] n_log;
    logic [K_W-1:0]     k;
    logic [LEAF_W-1:0]  bound;
    logic               keep_high;
    logic [BOUND_W-1:0] u_min;
    logic [RANK_W-1:0]  rank_min;
  } pattern_params_t;

  // inverse of the sub-block interleaver pattern
  typedef logic [BLOCKS-1:0][BLOCK_W-1:0] block_table_t;

  function automatic block_table_t subblock_inverse();
    block_table_t table_out;
    for (int i = 0; i < BLOCKS; i++) begin
      table_out[sop_tables_pkg::SUBBLOCK_PERM[i]] = BLOCK_W'(i);
    end
    return table_out;
  endfunction

  localparam block_table_t SUBBLOCK_INV = subblock_inverse();

  // first walk step from the most reliable end that holds a u index below N,
  // for each code length
  typedef logic [N_LOG_MAX:N_LOG_MIN][WALK_W-1:0] walk_start_t;

  function automatic walk_start_t walk_starts();
    walk_start_t table_out;
    for (int n_log = N_LOG_MIN; n_log <= N_LOG_MAX; n_log++) begin
      int first;
      first = N_MAX;
      for (int position = N_MAX - 1; position >= 0; position--) begin
        if (first == N_MAX && int'(sop_tables_pkg::RELIABILITY[position]) < (1 << n_log)) begin
          first = N_MAX - 1 - position;
        end
      end
      table_out[n_log] = WALK_W'(first >> WALK_LANE_W);
    end
    return table_out;
  endfunction

  localparam walk_start_t WALK_START = walk_starts();

endpackage
