`timescale 1ns / 100fs

module sop_ldpc_gls_reset_tb;

  localparam realtime HALF_PERIOD = 1.5625ns;
  localparam int RESET_CYCLES = 8;
  localparam int RUN_CYCLES = 256;
  localparam int CONTROLS = 10;
  localparam int HANDSHAKES = 8;
  localparam int REG_W = 32;
  localparam int DATA_W = 64;

  logic              clk;
  logic              rst_n;

  logic              axil_awready;
  logic              axil_wready;
  logic              axil_bvalid;
  logic              axil_arready;
  logic              axil_rvalid;
  logic              job_tready;
  logic              llr_tready;
  logic              res_tvalid;
  logic              res_tlast;
  logic              irq;

  logic [       1:0] axil_bresp;
  logic [ REG_W-1:0] axil_rdata;
  logic [       1:0] axil_rresp;
  logic [DATA_W-1:0] res_tdata;

  // every input idle and known, so only the state inside starts unknown
  sop_ldpc_top u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_axil_awvalid(1'b0),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr ('0),
      .i_axil_awprot (3'b000),
      .i_axil_wvalid (1'b0),
      .o_axil_wready (axil_wready),
      .i_axil_wdata  ('0),
      .i_axil_wstrb  ('0),
      .o_axil_bvalid (axil_bvalid),
      .i_axil_bready (1'b1),
      .o_axil_bresp  (axil_bresp),
      .i_axil_arvalid(1'b0),
      .o_axil_arready(axil_arready),
      .i_axil_araddr ('0),
      .i_axil_arprot (3'b000),
      .o_axil_rvalid (axil_rvalid),
      .i_axil_rready (1'b1),
      .o_axil_rdata  (axil_rdata),
      .o_axil_rresp  (axil_rresp),
      .i_job_tvalid  (1'b0),
      .o_job_tready  (job_tready),
      .i_job_tdata   ('0),
      .i_llr_tvalid  (1'b0),
      .o_llr_tready  (llr_tready),
      .i_llr_tdata   ('0),
      .i_llr_tlast   (1'b0),
      .o_res_tvalid  (res_tvalid),
      .i_res_tready  (1'b1),
      .o_res_tdata   (res_tdata),
      .o_res_tlast   (res_tlast),
      .o_irq         (irq)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // control outputs, the handshakes in the upper bits
  logic [CONTROLS-1:0] controls;
  bit   [CONTROLS-1:0] reported;
  bit   [CONTROLS-1:0] reported_high;
  int                  passed;
  int                  failed;

  assign controls = {
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_arready,
    axil_rvalid,
    job_tready,
    llr_tready,
    res_tvalid,
    res_tlast,
    irq
  };

  function automatic string control_name(int index);
    case (index)
      9: return "o_axil_awready";
      8: return "o_axil_wready";
      7: return "o_axil_bvalid";
      6: return "o_axil_arready";
      5: return "o_axil_rvalid";
      4: return "o_job_tready";
      3: return "o_llr_tready";
      2: return "o_res_tvalid";
      1: return "o_res_tlast";
      default: return "o_irq";
    endcase
  endfunction

  // the first unknown cycle of each output is reported
  task automatic check_controls(int cycle);
    bit known = 1'b1;
    for (int index = 0; index < CONTROLS; index++) begin
      if (controls[index] !== 1'b0 && controls[index] !== 1'b1) begin
        known = 1'b0;
        if (!reported[index]) begin
          reported[index] = 1'b1;
          $display("cycle %0d: %s is %b", cycle, control_name(index), controls[index]);
        end
      end
    end
    if (known) passed++;
    else failed++;
  endtask

  // no ready or valid while the reset is still asserted after an edge
  task automatic check_quiet(int cycle);
    bit quiet = 1'b1;
    for (int index = CONTROLS - HANDSHAKES; index < CONTROLS; index++) begin
      if (controls[index] !== 1'b0) begin
        quiet = 1'b0;
        if (!reported_high[index]) begin
          reported_high[index] = 1'b1;
          $display("cycle %0d: %s is %b in reset", cycle, control_name(index), controls[index]);
        end
      end
    end
    if (quiet) passed++;
    else failed++;
  endtask

  // cycles count from the first edge in reset, outputs are checked before the next edge
  initial begin
    passed = 0;
    failed = 0;
    reported = '0;
    reported_high = '0;
    rst_n = 1'b0;

    // Some output must be unknown before the first edge. A simulator that
    // starts its variables at zero would pass every later check.
    #(HALF_PERIOD / 2);
    if (^{controls, axil_bresp, axil_rdata, axil_rresp, res_tdata} === 1'bx) begin
      passed++;
    end else begin
      failed++;
      $display("every output is known before the first edge, so the state did not start unknown");
    end

    for (int cycle = 0; cycle < RESET_CYCLES + RUN_CYCLES; cycle++) begin
      @(posedge clk);
      @(negedge clk);
      if (cycle < RESET_CYCLES) check_quiet(cycle);
      if (cycle == RESET_CYCLES - 1) rst_n = 1'b1;
      check_controls(cycle);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish(0);
  end

endmodule
