package sop_tb_pkg;
  import sop_pkg::*;

  // register offsets
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 8'h00;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION = 8'h04;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 8'h08;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 8'h0C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 8'h10;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 8'h14;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_RESULTS = 8'h18;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_PASS = 8'h1C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_FAIL = 8'h20;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_EARLY_STOP = 8'h24;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_ERROR = 8'h28;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_CAPTURE = 8'h2C;

  localparam logic [AXIL_DATA_W-1:0] ID_VALUE = 32'h534F_5053;
  localparam logic [AXIL_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // STATUS and IRQ_STATUS fields
  localparam int STATUS_RESULT_PENDING = 10;
  localparam int IRQ_DONE = 0;
  localparam int IRQ_ERROR = 1;
  localparam int ERR_CAPTURE_VALID = 31;

  // result header fields
  localparam logic [WORD_W-1:0] HEADER_CYCLES_MASK = 64'h0000_FFFF_0000_0000;

  // targets
  localparam int LATENCY_TARGET = 2400;
  localparam int THROUGHPUT_TARGET = 120000;
  localparam int THROUGHPUT_CANDIDATES = 48;
  localparam int LLR_START_LIMIT = 8;

  // field helpers take whole words
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int descriptor_k(logic [WORD_W-1:0] descriptor);
    return int'(descriptor[7:0]);
  endfunction

  function automatic int descriptor_e(logic [WORD_W-1:0] descriptor);
    return int'(descriptor[31:16]);
  endfunction

  function automatic logic [TAG_W-1:0] descriptor_tag(logic [WORD_W-1:0] descriptor);
    return descriptor[63:48];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic descriptor_ok(logic [WORD_W-1:0] descriptor);
    int k = descriptor_k(descriptor);
    int e = descriptor_e(descriptor);
    return k >= K_MIN && k <= K_MAX && e >= k + CRC_LEN && e <= E_MAX;
  endfunction

  // code length selection, 38.212 section 5.3.1 with nmin 5 and nmax 9
  function automatic int code_log(int k, int e);
    int kc = k + CRC_LEN;
    int m = $clog2(e);
    int n1 = m;
    int n2 = $clog2(8 * kc);
    int n;
    if (8 * e <= 9 * (1 << (m - 1)) && 16 * kc < 9 * e) n1 = m - 1;
    n = (n1 < n2) ? n1 : n2;
    if (n > N_LOG_MAX) n = N_LOG_MAX;
    if (n < N_LOG_MIN) n = N_LOG_MIN;
    return n;
  endfunction

  // per-candidate cycle bound of the specification, decode start to result header
  function automatic int cycle_bound(int k, int e);
    int n_log = code_log(k, e);
    int n = 1 << n_log;
    return (n / 8) * (n_log + 11) + 15 * n / 16 + 3 * k + 64;
  endfunction

  // random draws of the stream models
  function automatic int percent_pick();
    int choice = $urandom_range(3);
    return (choice == 0) ? 0 : (choice == 1) ? 10 : (choice == 2) ? 30 : 60;
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [WORD_W-1:0] random_word();
    return {$urandom, $urandom};
  endfunction

  // expected header of a result the testbench derives without the model
  function automatic logic [WORD_W-1:0] error_header(logic [WORD_W-1:0] descriptor,
                                                     result_status_e status);
    result_header_t header;
    header = '0;
    header.status = status;
    header.k = descriptor[7:0];
    header.tag = descriptor_tag(descriptor);
    return header;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WORD_W-1:0] make_descriptor(int k, int e, int rnti, int tag);
    descriptor_t descriptor;
    descriptor = '0;
    descriptor.k = K_W'(k);
    descriptor.e = 16'(e);
    descriptor.rnti = RNTI_W'(rnti);
    descriptor.tag = TAG_W'(tag);
    return descriptor;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
