module sop_ldpc_host_regs
  import sop_ldpc_pkg::*;
#(
    parameter int HARQ_WORDS = HARQ_WORDS_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_axil_awvalid,
    output logic        o_axil_awready,
    // registers are whole words, the byte offset within a word is not decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 7:0] i_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        i_axil_wvalid,
    output logic        o_axil_wready,
    input  logic [31:0] i_axil_wdata,
    input  logic [ 3:0] i_axil_wstrb,
    output logic        o_axil_bvalid,
    input  logic        i_axil_bready,
    output logic [ 1:0] o_axil_bresp,
    input  logic        i_axil_arvalid,
    output logic        o_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 7:0] i_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        o_axil_rvalid,
    input  logic        i_axil_rready,
    output logic [31:0] o_axil_rdata,
    output logic [ 1:0] o_axil_rresp,

    // result headers as they are sent
    input logic                 i_sent,
    input status_e              i_sent_status,
    input logic    [ITER_W-1:0] i_sent_iterations,
    input logic    [ TAG_W-1:0] i_sent_tag,

    // status
    input logic [4:0] i_desc_count,
    input logic       i_combine_busy,
    input logic       i_decode_busy,
    input logic       i_result_pending,

    output logic o_irq
);

  localparam int INDEX_W = 6;
  localparam logic [31:0] ID_VALUE = 32'h534F_504C;
  localparam logic [31:0] VERSION_VALUE = 32'h0000_0100;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  typedef enum logic [INDEX_W-1:0] {
    REG_ID             = 6'd0,
    REG_VERSION        = 6'd1,
    REG_CTRL           = 6'd2,
    REG_STATUS         = 6'd3,
    REG_IRQ_STATUS     = 6'd4,
    REG_IRQ_ENABLE     = 6'd5,
    REG_CNT_RESULTS    = 6'd6,
    REG_CNT_PASS       = 6'd7,
    REG_CNT_FAIL       = 6'd8,
    REG_CNT_ERROR      = 6'd9,
    REG_CNT_ITERATIONS = 6'd10,
    REG_ERR_CAPTURE    = 6'd11,
    REG_HARQ_WORDS     = 6'd12
  } index_e;

  localparam int COUNTERS = 5;
  localparam int CNT_RESULTS = 0;
  localparam int CNT_PASS = 1;
  localparam int CNT_FAIL = 2;
  localparam int CNT_ERROR = 3;
  localparam int CNT_ITERATIONS = 4;

  localparam int IRQ_DONE = 0;
  localparam int IRQ_ERROR = 1;

  typedef struct packed {
    logic             valid;
    logic [11:0]      zero;
    status_e          status;
    logic [TAG_W-1:0] tag;
  } capture_t;

  // write channel, address and data are taken independently
  logic aw_full_r;
  logic [INDEX_W-1:0] aw_index_r;
  logic w_full_r;
  logic [31:0] w_data_r;
  logic [3:0] w_strb_r;
  logic b_valid_r;
  logic [1:0] b_resp_r;
  logic aw_fire;
  logic w_fire;
  logic aw_clk;
  logic w_clk;
  logic write;
  logic write_mapped;
  // only the low bits and bit 31 are writable anywhere in the map
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] write_bits;
  /* verilator lint_on UNUSEDSIGNAL */

  // read channel
  logic r_valid_r;
  logic [31:0] r_data_r;
  logic [1:0] r_resp_r;
  logic read;
  logic r_clk;
  logic [INDEX_W-1:0] read_index;
  logic [31:0] read_value;
  logic read_mapped;

  // registers
  logic [1:0] irq_status_r;
  logic [1:0] irq_enable_r;
  logic [COUNTERS-1:0][31:0] counter_r;
  capture_t capture_r;
  logic [COUNTERS-1:0][31:0] increment;
  logic [1:0] irq_set;
  logic error;
  logic clear_counters;
  logic clear_capture;

  assign o_axil_awready = i_rst_n && !aw_full_r;
  assign o_axil_wready = i_rst_n && !w_full_r;
  assign aw_fire = i_axil_awvalid && o_axil_awready;
  assign w_fire = i_axil_wvalid && o_axil_wready;
  assign write = aw_full_r && w_full_r && (!b_valid_r || i_axil_bready);
  assign write_bits = w_data_r & {{8{w_strb_r[3]}}, {8{w_strb_r[2]}}, {8{w_strb_r[1]}}, {8{w_strb_r[0]}}};
  assign write_mapped = aw_index_r <= REG_HARQ_WORDS;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_full_r <= 1'b0;
      w_full_r  <= 1'b0;
      b_valid_r <= 1'b0;
      b_resp_r  <= OKAY;
    end else begin
      if (aw_fire) begin
        aw_full_r <= 1'b1;
      end else if (write) begin
        aw_full_r <= 1'b0;
      end
      if (w_fire) begin
        w_full_r <= 1'b1;
      end else if (write) begin
        w_full_r <= 1'b0;
      end
      if (write) begin
        b_valid_r <= 1'b1;
        b_resp_r  <= write_mapped ? OKAY : SLVERR;
      end else if (i_axil_bready) begin
        b_valid_r <= 1'b0;
      end
    end
  end

  sop_clock_gate u_aw_gate (
      .i_clk    (i_clk),
      .i_en     (aw_fire),
      .i_test_en(1'b0),
      .o_clk    (aw_clk)
  );

  always_ff @(posedge aw_clk) begin
    aw_index_r <= i_axil_awaddr[7:2];
  end

  sop_clock_gate u_w_gate (
      .i_clk    (i_clk),
      .i_en     (w_fire),
      .i_test_en(1'b0),
      .o_clk    (w_clk)
  );

  always_ff @(posedge w_clk) begin
    w_data_r <= i_axil_wdata;
    w_strb_r <= i_axil_wstrb;
  end

  // read-only offsets ignore writes
  assign clear_counters = write && aw_index_r == REG_CTRL && write_bits[0];
  assign clear_capture = write && aw_index_r == REG_ERR_CAPTURE && write_bits[31];

  // result events
  assign error = i_sent && (i_sent_status == STATUS_BAD || i_sent_status == STATUS_LENGTH);
  assign irq_set[IRQ_DONE] = i_sent && !error;
  assign irq_set[IRQ_ERROR] = error;

  always_comb begin
    increment = '0;
    increment[CNT_RESULTS] = 32'(i_sent);
    increment[CNT_PASS] = 32'(i_sent && i_sent_status == STATUS_PASS);
    increment[CNT_FAIL] = 32'(i_sent && i_sent_status == STATUS_FAIL);
    increment[CNT_ERROR] = 32'(error);
    increment[CNT_ITERATIONS] = i_sent ? 32'(i_sent_iterations) : '0;
  end

  // a hardware event wins over a clear in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      counter_r    <= '0;
      capture_r    <= '0;
    end else begin
      if (write && aw_index_r == REG_IRQ_STATUS) begin
        irq_status_r <= (irq_status_r & ~write_bits[1:0]) | irq_set;
      end else begin
        irq_status_r <= irq_status_r | irq_set;
      end
      if (write && aw_index_r == REG_IRQ_ENABLE && w_strb_r[0]) begin
        irq_enable_r <= w_data_r[1:0];
      end
      for (int i = 0; i < COUNTERS; i++) begin
        counter_r[i] <= (clear_counters ? '0 : counter_r[i]) + increment[i];
      end
      if (error && (!capture_r.valid || clear_capture)) begin
        capture_r.valid  <= 1'b1;
        capture_r.status <= i_sent_status;
        capture_r.tag    <= i_sent_tag;
      end else if (clear_capture) begin
        capture_r.valid <= 1'b0;
      end
    end
  end

  // read channel, data in the cycle after the address
  assign o_axil_arready = i_rst_n && !r_valid_r;
  assign read = i_axil_arvalid && o_axil_arready;
  assign read_index = i_axil_araddr[7:2];

  always_comb begin
    read_mapped = 1'b1;
    read_value  = '0;
    unique case (read_index)
      REG_ID:             read_value = ID_VALUE;
      REG_VERSION:        read_value = VERSION_VALUE;
      REG_CTRL:           read_value = '0;
      REG_STATUS: begin
        read_value[4:0] = i_desc_count;
        read_value[8]   = i_combine_busy;
        read_value[9]   = i_decode_busy;
        read_value[10]  = i_result_pending;
      end
      REG_IRQ_STATUS:     read_value[1:0] = irq_status_r;
      REG_IRQ_ENABLE:     read_value[1:0] = irq_enable_r;
      REG_CNT_RESULTS:    read_value = counter_r[CNT_RESULTS];
      REG_CNT_PASS:       read_value = counter_r[CNT_PASS];
      REG_CNT_FAIL:       read_value = counter_r[CNT_FAIL];
      REG_CNT_ERROR:      read_value = counter_r[CNT_ERROR];
      REG_CNT_ITERATIONS: read_value = counter_r[CNT_ITERATIONS];
      REG_ERR_CAPTURE:    read_value = capture_r;
      REG_HARQ_WORDS:     read_value = 32'(HARQ_WORDS);
      default:            read_mapped = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else if (read) begin
      r_valid_r <= 1'b1;
    end else if (i_axil_rready) begin
      r_valid_r <= 1'b0;
    end
  end

  // the read data clears in reset, so the bus outputs are known after it
  sop_clock_gate u_r_gate (
      .i_clk    (i_clk),
      .i_en     (read || !i_rst_n),
      .i_test_en(1'b0),
      .o_clk    (r_clk)
  );

  always_ff @(posedge r_clk) begin
    if (!i_rst_n) begin
      r_data_r <= '0;
      r_resp_r <= OKAY;
    end else begin
      r_data_r <= read_value;
      r_resp_r <= read_mapped ? OKAY : SLVERR;
    end
  end

  assign o_axil_bvalid = i_rst_n && b_valid_r;
  assign o_axil_bresp = b_resp_r;
  assign o_axil_rvalid = i_rst_n && r_valid_r;
  assign o_axil_rdata = r_data_r;
  assign o_axil_rresp = r_resp_r;
  assign o_irq = |(irq_status_r & irq_enable_r);

`ifndef SYNTHESIS
  a_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ));
  a_r_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(
      o_axil_rdata
  ) && $stable(
      o_axil_rresp
  ));
  a_one_read_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axil_rvalid |-> !o_axil_arready);
  a_capture_holds_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      capture_r.valid |-> capture_r.status inside {STATUS_BAD, STATUS_LENGTH});
  // requests accepted and not yet answered
  logic [1:0] aw_open_r;
  logic [1:0] w_open_r;
  logic [1:0] ar_open_r;
  logic b_fire;
  logic r_fire;

  assign b_fire = o_axil_bvalid && i_axil_bready;
  assign r_fire = o_axil_rvalid && i_axil_rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r <= '0;
      w_open_r  <= '0;
      ar_open_r <= '0;
    end else begin
      aw_open_r <= aw_open_r + 2'(aw_fire) - 2'(b_fire);
      w_open_r  <= w_open_r + 2'(w_fire) - 2'(b_fire);
      ar_open_r <= ar_open_r + 2'(read) - 2'(r_fire);
    end
  end

  a_b_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid |-> aw_open_r != '0 && w_open_r != '0);
  a_r_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axil_rvalid |-> ar_open_r != '0);
  a_idle_after_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> !o_axil_bvalid && !o_axil_rvalid);
`endif

endmodule
