module sop_host_regs
  import sop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    // byte lanes within a word are chosen by the write strobes
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    input  logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [            3:0] i_axil_wstrb,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    output logic [            1:0] o_axil_bresp,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,

    input logic                       i_result_valid,
    input result_status_e             i_result_status,
    input logic           [TAG_W-1:0] i_result_tag,
    input logic           [      4:0] i_desc_count,
    input logic                       i_load_busy,
    input logic                       i_decode_busy,
    input logic                       i_result_pending,

    output logic o_irq
);

  localparam int WORD_ADDR_W = AXIL_ADDR_W - 2;
  localparam int IRQ_W = 2;
  localparam int IRQ_DONE = 0;
  localparam int IRQ_ERROR = 1;

  localparam logic [AXIL_DATA_W-1:0] ID_VALUE = 32'h534F_5053;
  localparam logic [AXIL_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef enum logic [WORD_ADDR_W-1:0] {
    REG_ID             = 6'h00,
    REG_VERSION        = 6'h01,
    REG_CTRL           = 6'h02,
    REG_STATUS         = 6'h03,
    REG_IRQ_STATUS     = 6'h04,
    REG_IRQ_ENABLE     = 6'h05,
    REG_CNT_RESULTS    = 6'h06,
    REG_CNT_PASS       = 6'h07,
    REG_CNT_FAIL       = 6'h08,
    REG_CNT_EARLY_STOP = 6'h09,
    REG_CNT_ERROR      = 6'h0A,
    REG_ERR_CAPTURE    = 6'h0B
  } reg_index_e;

  typedef enum int {
    CNT_RESULTS    = 0,
    CNT_PASS       = 1,
    CNT_FAIL       = 2,
    CNT_EARLY_STOP = 3,
    CNT_ERROR      = 4
  } counter_e;
  localparam int NUM_COUNTERS = 5;

  typedef struct packed {
    logic             valid;
    logic [11:0]      reserved;
    result_status_e   status;
    logic [TAG_W-1:0] tag;
  } err_capture_t;

  // write channel
  logic aw_held_r;
  logic aw_held_nxt;
  logic [WORD_ADDR_W-1:0] aw_index_r;
  logic [WORD_ADDR_W-1:0] aw_index_nxt;
  logic w_held_r;
  logic w_held_nxt;
  logic [AXIL_DATA_W-1:0] w_data_r;
  logic [AXIL_DATA_W-1:0] w_data_nxt;
  logic [3:0] w_strb_r;
  logic [3:0] w_strb_nxt;
  logic bvalid_r;
  logic bvalid_nxt;
  logic [1:0] bresp_r;
  logic [1:0] bresp_nxt;
  logic aw_fire;
  logic w_fire;
  logic write_fire;
  // only the low bits and bit 31 are writable anywhere in the map
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AXIL_DATA_W-1:0] write_bits;
  /* verilator lint_on UNUSEDSIGNAL */

  // read channel
  logic rvalid_r;
  logic rvalid_nxt;
  logic [AXIL_DATA_W-1:0] rdata_r;
  logic [AXIL_DATA_W-1:0] rdata_nxt;
  logic [1:0] rresp_r;
  logic [1:0] rresp_nxt;
  logic ar_fire;
  logic [WORD_ADDR_W-1:0] ar_index;
  logic [AXIL_DATA_W-1:0] read_value;
  logic read_mapped;

  // registers
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_status_nxt;
  logic [IRQ_W-1:0] irq_enable_r;
  logic [IRQ_W-1:0] irq_enable_nxt;
  logic [IRQ_W-1:0] irq_set;
  logic [NUM_COUNTERS-1:0][AXIL_DATA_W-1:0] counter_r;
  logic [NUM_COUNTERS-1:0][AXIL_DATA_W-1:0] counter_nxt;
  logic [NUM_COUNTERS-1:0] counter_inc;
  err_capture_t err_capture_r;
  err_capture_t err_capture_nxt;
  logic counter_clear;
  logic irq_clear_write;
  logic enable_write;
  logic capture_clear;
  logic error_result;

  // write address and data latch independently
  assign o_axil_awready = i_rst_n && !aw_held_r;
  assign o_axil_wready = i_rst_n && !w_held_r;
  assign aw_fire = i_axil_awvalid && o_axil_awready;
  assign w_fire = i_axil_wvalid && o_axil_wready;
  assign write_fire = aw_held_r && w_held_r && (!bvalid_r || i_axil_bready);

  assign write_bits = w_data_r & {{8{w_strb_r[3]}}, {8{w_strb_r[2]}}, {8{w_strb_r[1]}}, {8{w_strb_r[0]}}};

  always_comb begin
    aw_held_nxt  = aw_held_r;
    aw_index_nxt = aw_index_r;
    w_held_nxt   = w_held_r;
    w_data_nxt   = w_data_r;
    w_strb_nxt   = w_strb_r;
    bvalid_nxt   = bvalid_r;
    bresp_nxt    = bresp_r;

    if (write_fire) begin
      aw_held_nxt = 1'b0;
      w_held_nxt  = 1'b0;
    end
    if (aw_fire) begin
      aw_held_nxt  = 1'b1;
      aw_index_nxt = i_axil_awaddr[AXIL_ADDR_W-1:2];
    end
    if (w_fire) begin
      w_held_nxt = 1'b1;
      w_data_nxt = i_axil_wdata;
      w_strb_nxt = i_axil_wstrb;
    end

    if (write_fire) begin
      bvalid_nxt = 1'b1;
      bresp_nxt  = (aw_index_r <= REG_ERR_CAPTURE) ? RESP_OKAY : RESP_SLVERR;
    end else if (i_axil_bready) begin
      bvalid_nxt = 1'b0;
    end
  end

  // write strobes per register
  assign counter_clear = write_fire && aw_index_r == REG_CTRL && write_bits[0];
  assign irq_clear_write = write_fire && aw_index_r == REG_IRQ_STATUS;
  assign enable_write = write_fire && aw_index_r == REG_IRQ_ENABLE && w_strb_r[0];
  assign capture_clear = write_fire && aw_index_r == REG_ERR_CAPTURE && write_bits[31];

  // result events
  assign error_result = i_result_valid &&
      (i_result_status == ST_BAD_DESC || i_result_status == ST_LENGTH_ERR);
  assign irq_set[IRQ_DONE] = i_result_valid && !error_result;
  assign irq_set[IRQ_ERROR] = error_result;

  assign counter_inc[CNT_RESULTS] = i_result_valid;
  assign counter_inc[CNT_PASS] = i_result_valid && i_result_status == ST_PASS;
  assign counter_inc[CNT_FAIL] = i_result_valid && i_result_status == ST_FAIL;
  assign counter_inc[CNT_EARLY_STOP] = i_result_valid && i_result_status == ST_EARLY_STOP;
  assign counter_inc[CNT_ERROR] = error_result;

  // a hardware set wins over a clear in the same cycle
  always_comb begin
    irq_status_nxt = irq_status_r;
    if (irq_clear_write) begin
      irq_status_nxt = irq_status_r & ~write_bits[IRQ_W-1:0];
    end
    irq_status_nxt = irq_status_nxt | irq_set;

    irq_enable_nxt = enable_write ? w_data_r[IRQ_W-1:0] : irq_enable_r;

    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (counter_clear) begin
        counter_nxt[i] = AXIL_DATA_W'(counter_inc[i]);
      end else begin
        counter_nxt[i] = counter_r[i] + AXIL_DATA_W'(counter_inc[i]);
      end
    end

    err_capture_nxt = err_capture_r;
    if (capture_clear) begin
      err_capture_nxt.valid = 1'b0;
    end
    if (error_result && (!err_capture_r.valid || capture_clear)) begin
      err_capture_nxt.valid  = 1'b1;
      err_capture_nxt.status = i_result_status;
      err_capture_nxt.tag    = i_result_tag;
    end
  end

  // read path
  assign o_axil_arready = i_rst_n && !rvalid_r;
  assign ar_fire = i_axil_arvalid && o_axil_arready;
  assign ar_index = i_axil_araddr[AXIL_ADDR_W-1:2];

  always_comb begin
    read_mapped = 1'b1;
    read_value  = '0;
    case (ar_index)
      REG_ID:             read_value = ID_VALUE;
      REG_VERSION:        read_value = VERSION_VALUE;
      REG_CTRL:           read_value = '0;
      REG_STATUS: begin
        read_value[4:0] = i_desc_count;
        read_value[8]   = i_load_busy;
        read_value[9]   = i_decode_busy;
        read_value[10]  = i_result_pending;
      end
      REG_IRQ_STATUS:     read_value[IRQ_W-1:0] = irq_status_r;
      REG_IRQ_ENABLE:     read_value[IRQ_W-1:0] = irq_enable_r;
      REG_CNT_RESULTS:    read_value = counter_r[CNT_RESULTS];
      REG_CNT_PASS:       read_value = counter_r[CNT_PASS];
      REG_CNT_FAIL:       read_value = counter_r[CNT_FAIL];
      REG_CNT_EARLY_STOP: read_value = counter_r[CNT_EARLY_STOP];
      REG_CNT_ERROR:      read_value = counter_r[CNT_ERROR];
      REG_ERR_CAPTURE:    read_value = err_capture_r;
      default:            read_mapped = 1'b0;
    endcase
  end

  always_comb begin
    rvalid_nxt = rvalid_r;
    rdata_nxt  = rdata_r;
    rresp_nxt  = rresp_r;
    if (ar_fire) begin
      rvalid_nxt = 1'b1;
      rdata_nxt  = read_value;
      rresp_nxt  = read_mapped ? RESP_OKAY : RESP_SLVERR;
    end else if (i_axil_rready) begin
      rvalid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r     <= 1'b0;
      aw_index_r    <= '0;
      w_held_r      <= 1'b0;
      w_data_r      <= '0;
      w_strb_r      <= '0;
      bvalid_r      <= 1'b0;
      bresp_r       <= RESP_OKAY;
      rvalid_r      <= 1'b0;
      rdata_r       <= '0;
      rresp_r       <= RESP_OKAY;
      irq_status_r  <= '0;
      irq_enable_r  <= '0;
      err_capture_r <= '0;
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        counter_r[i] <= '0;
      end
    end else begin
      aw_held_r     <= aw_held_nxt;
      aw_index_r    <= aw_index_nxt;
      w_held_r      <= w_held_nxt;
      w_data_r      <= w_data_nxt;
      w_strb_r      <= w_strb_nxt;
      bvalid_r      <= bvalid_nxt;
      bresp_r       <= bresp_nxt;
      rvalid_r      <= rvalid_nxt;
      rdata_r       <= rdata_nxt;
      rresp_r       <= rresp_nxt;
      irq_status_r  <= irq_status_nxt;
      irq_enable_r  <= irq_enable_nxt;
      err_capture_r <= err_capture_nxt;
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        counter_r[i] <= counter_nxt[i];
      end
    end
  end

  assign o_axil_bvalid = i_rst_n && bvalid_r;
  assign o_axil_bresp = bresp_r;
  assign o_axil_rvalid = i_rst_n && rvalid_r;
  assign o_axil_rdata = rdata_r;
  assign o_axil_rresp = rresp_r;
  assign o_irq = |(irq_status_r & irq_enable_r);

`ifndef SYNTHESIS
  a_bvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ));
  a_rvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(
      o_axil_rdata
  ) && $stable(
      o_axil_rresp
  ));
  a_no_read_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axil_rvalid |-> !o_axil_arready);
  a_write_needs_both_halves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_fire |-> aw_held_r && w_held_r);
  a_bresp_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid |-> o_axil_bresp == RESP_OKAY || o_axil_bresp == RESP_SLVERR);
  a_capture_is_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      err_capture_r.valid |-> err_capture_r.status == ST_BAD_DESC
      || err_capture_r.status == ST_LENGTH_ERR);
`endif

endmodule
