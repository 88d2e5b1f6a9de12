`ifndef SOP_LDPC_LANES
`define SOP_LDPC_LANES 384
`endif

package sop_ldpc_pkg;

  // datapath size, reduced builds set SOP_LDPC_LANES to a multiple of 32
  parameter int LANES = `SOP_LDPC_LANES;
  parameter int GROUP_LANES = 32;
  parameter int GROUPS = LANES / GROUP_LANES;
  parameter int GROUP_W = 4;
  parameter int LANE_W = 9;

  // soft values
  parameter int LLR_W = 6;
  parameter int APP_W = 8;
  parameter int MSG_W = 6;
  parameter int APP_MAX = 127;
  parameter int HARQ_MAX = 31;
  parameter int RECORD_W = 2 * MSG_W + 6;

  // base graphs
  parameter int COLS = 68;
  parameter int COL_W = 7;
  parameter int LAYERS_MAX = 46;
  parameter int LAYER_W = 6;
  parameter int EDGES_MAX = 316;
  parameter int EDGE_W = 9;
  parameter int DEGREE_MAX = 19;
  parameter int POS_W = 5;
  parameter int SET_W = 3;
  parameter int INFO_COLS_MAX = 22;
  parameter int INFO_COL_W = 5;

  // descriptor field widths
  parameter int TAG_W = 16;
  parameter int Z_W = 9;
  parameter int KP_W = 14;
  parameter int E_W = 17;
  parameter int NCB_W = 15;
  parameter int ITER_W = 6;
  parameter int REGION_W = 16;
  parameter int QM_W = 4;
  parameter int QM_MAX = 8;
  parameter int E_MAX = 131064;
  parameter int ROW_LEN_W = 16;
  parameter int BEAT_W = 15;

  // HARQ buffer
  parameter int HARQ_WORDS_DEFAULT = 8192;
  parameter int HARQ_LANES = 32;
  parameter int HARQ_WORD_W = HARQ_LANES * LLR_W;
  parameter int REGION_COLS_MAX = 66;
  parameter int REGION_WORDS_MAX = REGION_COLS_MAX * GROUPS;
  parameter int REGION_WORD_W = 10;

  // output
  parameter int KP_MAX = 8448;
  parameter int OUT_WORDS = KP_MAX / 64;
  parameter int CYCLE_W = 16;

  typedef enum logic [1:0] {
    CRC_NONE = 2'd0,
    CRC_16   = 2'd1,
    CRC_24A  = 2'd2,
    CRC_24B  = 2'd3
  } crc_e;

  typedef enum logic [2:0] {
    STATUS_PASS   = 3'd0,
    STATUS_FAIL   = 3'd1,
    STATUS_BAD    = 3'd2,
    STATUS_LENGTH = 3'd3
  } status_e;

  // descriptor as received, two job beats
  typedef struct packed {
    logic [REGION_W-1:0] region;
    logic [ITER_W-1:0]   iter_max;
    logic [LAYER_W-1:0]  layers;
    logic [E_W-1:0]      e;
    logic [NCB_W-1:0]    ncb;
    logic [KP_W-1:0]     kp;
    logic [Z_W-1:0]      z;
    logic [QM_W-1:0]     qm;
    crc_e                crc;
    logic [1:0]          rv;
    logic                combine;
    logic                bg2;
    logic [TAG_W-1:0]    tag;
  } desc_t;

  // circular-buffer position split into column (position div Z) and lane (position mod Z)
  typedef struct packed {
    logic [COL_W-1:0]  col;
    logic [LANE_W-1:0] lane;
  } cbpos_t;

  // rate recovery job, one per descriptor that has an LLR packet
  typedef struct packed {
    logic                         drop;
    logic                         combine;
    logic [QM_W-1:0]              qm;
    logic [E_W-1:0]               e;
    logic [BEAT_W-1:0]            beats;
    logic [ROW_LEN_W-1:0]         row_len;
    logic [Z_W-1:0]               z;
    logic [GROUP_W-1:0]           words;
    logic [NCB_W-1:0]             ncb;
    logic [NCB_W-1:0]             fill_start;
    logic [NCB_W-1:0]             fill_end;
    cbpos_t                       fill_end_pos;
    logic [QM_MAX-1:0][NCB_W-1:0] row_start;
    cbpos_t [QM_MAX-1:0]          row_start_pos;
  } rcv_job_t;

  // combine request of one HARQ word, lanes outside the mask are left alone
  typedef struct packed {
    logic                             last;
    logic [REGION_WORD_W-1:0]         word;
    logic [HARQ_LANES-1:0]            mask;
    logic [HARQ_LANES-1:0][LLR_W-1:0] data;
  } harq_req_t;

  // load of one code block from its region into the APP memory
  typedef struct packed {
    logic [REGION_W-1:0] base;
    logic [Z_W-1:0]      z;
    logic [GROUP_W-1:0]  words;
    logic [COL_W-1:0]    cols;
    logic [KP_W-1:0]     kp;
    logic [KP_W-1:0]     k;
    logic [NCB_W-1:0]    ncb;
  } load_cfg_t;

  // one 32-lane group of one APP column, written by the loader
  typedef struct packed {
    logic [COL_W-1:0]                  col;
    logic [GROUP_W-1:0]                group;
    logic [GROUP_LANES-1:0][APP_W-1:0] data;
  } app_load_t;

  // decode of one code block
  typedef struct packed {
    logic                  bg2;
    logic [SET_W-1:0]      set;
    logic [Z_W-1:0]        z;
    logic [LAYER_W-1:0]    layers;
    logic [ITER_W-1:0]     iter_max;
    logic [INFO_COL_W-1:0] info_cols;
  } dec_cfg_t;

  // one edge of the layer sequence, shift already reduced mod Z
  typedef struct packed {
    logic [COL_W-1:0]   col;
    logic [Z_W-1:0]     shift;
    logic [EDGE_W-1:0]  index;
    logic [LAYER_W-1:0] layer;
    logic [POS_W-1:0]   pos;
    logic               first;
    logic               last;
    logic               iter_last;
  } edge_t;

  // phase-1 edge for the lanes, three cycles ahead of its APP vector
  typedef struct packed {
    logic [1:0]         slot;
    logic [EDGE_W-1:0]  index;
    logic [LAYER_W-1:0] layer;
    logic [POS_W-1:0]   pos;
    logic               first;
    logic               last;
    logic               iter0;
  } lane_issue_t;

  // phase-2 edge for the lanes, two cycles ahead of its new APP vector
  typedef struct packed {
    logic [1:0]         slot;
    logic [EDGE_W-1:0]  index;
    logic [LAYER_W-1:0] layer;
    logic [POS_W-1:0]   pos;
    logic               first;
    logic               last;
  } lane_write_t;

  // per code block settings of the output unit
  typedef struct packed {
    logic [Z_W-1:0]  z;
    logic [KP_W-1:0] kp;
    crc_e            crc;
    logic [KP_W-1:0] length;
  } out_cfg_t;

  // result header fields, TAG and CYCLES are zero until the host fills them
  parameter int HDR_STATUS_LSB = 0;
  parameter int HDR_ITER_LSB = 8;
  parameter int HDR_LENGTH_LSB = 16;
  parameter int HDR_CYCLES_LSB = 32;
  parameter int HDR_TAG_LSB = 48;

  // decode pipeline latencies
  parameter int SHIFT_LATENCY = 2;
  parameter int ISSUE_TO_APP = 3;
  parameter int WRITE_TO_APP = 2;

endpackage
