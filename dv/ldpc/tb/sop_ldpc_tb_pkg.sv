package sop_ldpc_tb_pkg;

  localparam int DATA_W = 64;
  localparam int ADDR_W = 8;
  localparam int REG_W = 32;

  // register offsets
  localparam logic [ADDR_W-1:0] REG_ID = 8'h00;
  localparam logic [ADDR_W-1:0] REG_VERSION = 8'h04;
  localparam logic [ADDR_W-1:0] REG_CTRL = 8'h08;
  localparam logic [ADDR_W-1:0] REG_STATUS = 8'h0C;
  localparam logic [ADDR_W-1:0] REG_IRQ_STATUS = 8'h10;
  localparam logic [ADDR_W-1:0] REG_IRQ_ENABLE = 8'h14;
  localparam logic [ADDR_W-1:0] REG_CNT_RESULTS = 8'h18;
  localparam logic [ADDR_W-1:0] REG_CNT_PASS = 8'h1C;
  localparam logic [ADDR_W-1:0] REG_CNT_FAIL = 8'h20;
  localparam logic [ADDR_W-1:0] REG_CNT_ERROR = 8'h24;
  localparam logic [ADDR_W-1:0] REG_CNT_ITERATIONS = 8'h28;
  localparam logic [ADDR_W-1:0] REG_ERR_CAPTURE = 8'h2C;
  localparam logic [ADDR_W-1:0] REG_HARQ_WORDS = 8'h30;

  localparam logic [REG_W-1:0] ID_VALUE = 32'h534F_504C;
  localparam logic [REG_W-1:0] VERSION_VALUE = 32'h0000_0100;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // register fields
  localparam int STATUS_COMBINE_BUSY = 8;
  localparam int STATUS_DECODE_BUSY = 9;
  localparam int STATUS_RESULT_PENDING = 10;
  localparam logic [REG_W-1:0] STATUS_MASK = 32'h0000_071F;
  localparam int IRQ_DONE = 0;
  localparam int IRQ_ERROR = 1;
  localparam int ERR_CAPTURE_VALID = 31;
  localparam logic [REG_W-1:0] ERR_CAPTURE_MASK = 32'h8007_FFFF;

  // result status
  localparam int ST_PASS = 0;
  localparam int ST_FAIL = 1;
  localparam int ST_BAD = 2;
  localparam int ST_LENGTH = 3;

  // block limits of the specification
  localparam int DESC_DEPTH = 16;
  localparam int HARQ_WORDS = 8192;
  localparam int E_LIMIT = 131064;
  localparam int LLR_START_LIMIT = 256;

  // targets
  localparam int T1_TARGET = 86500;
  localparam int T2_TARGET = 28800;
  localparam int THROUGHPUT_CBS = 16;
  localparam int LATENCY_TARGET = 5000;

  // descriptor as the vector file gives it
  typedef struct {
    int tag;
    int bg;
    int z;
    int kp;
    int crc;
    int qm;
    int e;
    int rv;
    int ncb;
    int layers;
    int iter_max;
    int region;
    int mode;
  } cb_desc_t;

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  function automatic int crc_length(int crc);
    return (crc == 0) ? 0 : (crc == 1) ? 16 : 24;
  endfunction

  function automatic int info_cols(int bg);
    return (bg == 1) ? 22 : 10;
  endfunction

  function automatic int region_words(cb_desc_t desc);
    return ceil_div(desc.ncb, desc.z) * ceil_div(desc.z, 32);
  endfunction

  // Fields are cut to their widths, and the ignored bits of beat 1 carry noise.
  function automatic logic [DATA_W-1:0] job_beat0(cb_desc_t desc);
    logic [DATA_W-1:0] beat;
    beat[15:0]  = 16'(desc.tag);
    beat[16]    = (desc.bg == 2);
    beat[17]    = 1'(desc.mode);
    beat[19:18] = 2'(desc.rv);
    beat[21:20] = 2'(desc.crc);
    beat[25:22] = 4'(desc.qm);
    beat[34:26] = 9'(desc.z);
    beat[48:35] = 14'(desc.kp);
    beat[63:49] = 15'(desc.ncb);
    return beat;
  endfunction

  function automatic logic [DATA_W-1:0] job_beat1(cb_desc_t desc);
    logic [DATA_W-1:0] beat;
    beat[16:0]  = 17'(desc.e);
    beat[22:17] = 6'(desc.layers);
    beat[28:23] = 6'(desc.iter_max);
    beat[31:29] = 3'($urandom);
    beat[47:32] = 16'(desc.region);
    beat[63:48] = 16'($urandom);
    return beat;
  endfunction

  // rejection rules of the specification on the field values as sent
  function automatic bit rejected(cb_desc_t desc, int sizes[$], int lanes);
    int z = desc.z % 512;
    int kp = desc.kp % 16384;
    int e = desc.e % 131072;
    int ncb = desc.ncb % 32768;
    int layers = desc.layers % 64;
    int qm = desc.qm % 16;
    int k = info_cols(desc.bg) * z;
    int n = ((desc.bg == 1) ? 66 : 50) * z;
    int filler_end = k - 2 * z;
    int filler_start = (kp - 2 * z > 0) ? kp - 2 * z : 0;
    int found[$] = sizes.find_first with (item == z);
    if (found.size() == 0 || z > lanes) return 1'b1;
    if (kp > k || kp <= crc_length(desc.crc % 4)) return 1'b1;
    if (!(qm inside {2, 4, 6, 8})) return 1'b1;
    if (e == 0 || e > E_LIMIT || e % qm != 0) return 1'b1;
    if (ncb <= filler_end || ncb > n || ncb - (filler_end - filler_start) < 32) return 1'b1;
    if (layers < 4 || layers > ((desc.bg == 1) ? 46 : 42)) return 1'b1;
    if (desc.iter_max % 64 == 0) return 1'b1;
    return desc.region % 65536 + ceil_div(ncb, z) * ceil_div(z, 32) > HARQ_WORDS;
  endfunction

  // cycle bound of the specification; degree holds the base-graph row degrees
  function automatic int cycle_bound(cb_desc_t desc, int degree[$]);
    int words = ceil_div(desc.z, 32);
    int columns = info_cols(desc.bg) + desc.layers;
    int layer_sum = 0;
    for (int layer = 0; layer < desc.layers && layer < degree.size(); layer++) begin
      layer_sum += 2 * degree[layer] + 8;
    end
    return columns * words + desc.iter_max * layer_sum + ceil_div(
        desc.kp, desc.z
    ) * (words + 8) + ceil_div(
        desc.kp, 64
    ) + 128;
  endfunction

  // random draws of the stream models
  function automatic int percent_pick();
    int choice = $urandom_range(3);
    return (choice == 0) ? 0 : (choice == 1) ? 10 : (choice == 2) ? 30 : 60;
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [DATA_W-1:0] random_word();
    return {$urandom, $urandom};
  endfunction

endpackage
