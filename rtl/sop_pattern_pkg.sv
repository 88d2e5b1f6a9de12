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

  // eight entries per cycle through both setup tables
  localparam int GROUP = 8;
  localparam int GROUP_W = 3;
  localparam int WALK_STEPS = N_MAX / GROUP;
  localparam int WALK_W = 6;

  // pi table, eight 8-bit entries a word and one region per buffer
  localparam int PI_W = 8;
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
    logic [N_LOG_W-1:0]  n_log;
    logic [K_W-1:0]      k;
    logic [BLOCKS-1:0]   block_full;
    logic [BLOCK_W-1:0]  edge_block;
    logic [OFFSET_W-1:0] edge_offset;
    logic                edge_keep_high;
    logic [BOUND_W-1:0]  u_min;
    logic [RANK_W-1:0]   rank_min;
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

endpackage
