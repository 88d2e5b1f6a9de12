package sop_pkg;

  // list and code size
  localparam int L = 8;
  localparam int SLOT_W = 3;
  localparam int N_LOG_MIN = 5;
  localparam int N_LOG_MAX = 9;
  localparam int N_MAX = 512;
  localparam int N_LOG_W = 4;
  localparam int LEAF_W = 9;

  // soft values
  localparam int PORT_LLR_W = 6;
  localparam int LLR_W = 8;
  localparam int LLR_MAX = 127;
  localparam int LANES = 8;
  localparam int WORD_W = 64;

  // channel buffers: two buffers, each a lower and an upper half of 32 words
  localparam int NUM_BUFS = 2;
  localparam int BUF_W = 1;
  localparam int CHAN_DEPTH = 32;
  localparam int CHAN_ADDR_W = 5;

  // internal llr banks: levels 4 to 8 of one half in words 1 to 31, levels 1 to 3 in words 33 to 35
  localparam int BANK_ADDR_W = 6;

  // metrics
  localparam int METRIC_W = 12;
  localparam logic [METRIC_W-1:0] METRIC_MAX = '1;

  // payload and crc
  localparam int K_MIN = 1;
  localparam int K_MAX = 140;
  localparam int K_W = 8;
  localparam int CRC_LEN = 24;
  localparam int KC_MAX = K_MAX + CRC_LEN;
  localparam int KC_W = 8;

  // received length
  localparam int E_MAX = 2048;
  localparam int E_W = 12;

  // descriptor and result fields
  localparam int RNTI_W = 16;
  localparam int TAG_W = 16;
  localparam int CYCLE_W = 16;
  localparam int PAYLOAD_BEATS_MAX = (K_MAX + WORD_W - 1) / WORD_W;

  // axi4-lite
  localparam int AXIL_ADDR_W = 8;
  localparam int AXIL_DATA_W = 32;

  // queues
  localparam int DESC_DEPTH = 16;
  localparam int RESULT_DEPTH = 2;

  typedef enum logic [1:0] {
    RM_REPETITION = 2'd0,
    RM_PUNCTURING = 2'd1,
    RM_SHORTENING = 2'd2
  } rm_mode_e;

  typedef enum logic [1:0] {
    LEAF_FROZEN  = 2'd0,
    LEAF_PAYLOAD = 2'd1,
    LEAF_CRC     = 2'd2
  } leaf_kind_e;

  // index holds the payload bit j or the crc bit m
  typedef struct packed {
    leaf_kind_e      kind;
    logic [KC_W-1:0] index;
  } leaf_type_t;

  typedef enum logic [2:0] {
    ST_PASS       = 3'd0,
    ST_FAIL       = 3'd1,
    ST_EARLY_STOP = 3'd2,
    ST_BAD_DESC   = 3'd3,
    ST_LENGTH_ERR = 3'd4
  } result_status_e;

  // job stream beat
  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [RNTI_W-1:0] rnti;
    logic [15:0]       e;
    logic [7:0]        reserved;
    logic [K_W-1:0]    k;
  } descriptor_t;

  // accepted candidate with its derived code parameters
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [RNTI_W-1:0]  rnti;
    logic [E_W-1:0]     e;
    logic [K_W-1:0]     k;
    logic [N_LOG_W-1:0] n_log;
    rm_mode_e           mode;
  } job_t;

  // first beat of every result packet
  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic [CYCLE_W-1:0]  cycles;
    logic [3:0]          reserved_hi;
    logic [METRIC_W-1:0] metric;
    logic [K_W-1:0]      k;
    logic [4:0]          reserved_lo;
    result_status_e      status;
  } result_header_t;

  typedef logic [L-1:0][SLOT_W-1:0] slot_vec_t;
  typedef logic [L-1:0][LLR_W-1:0] llr_vec_t;
  typedef logic [L-1:0][METRIC_W-1:0] metric_vec_t;
  typedef logic [L-1:0][N_LOG_MAX-1:0][SLOT_W-1:0] row_ptr_t;

endpackage
