module sop_pattern
  import sop_pkg::*;
  import sop_pattern_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_cmd_valid,
    output logic             o_cmd_ready,
    input  logic [BUF_W-1:0] i_cmd_buf,
    input  job_t             i_cmd_job,
    output logic             o_done,

    input  logic                   i_dec_start,
    input  logic       [BUF_W-1:0] i_dec_buf,
    output logic                   o_leaf_type_valid,
    output leaf_type_t             o_leaf_type,
    input  logic                   i_leaf_type_pop
);

  logic                            done;
  logic            [    BUF_W-1:0] done_buf;
  pattern_params_t                 setup_params;
  pattern_params_t                 params       [NUM_BUFS];
  logic            [    BUF_W-1:0] stream_buf;
  logic                            setup_busy_r;
  logic            [    BUF_W-1:0] setup_buf_r;

  // pi table ports
  logic                            wr_en;
  logic            [PI_ADDR_W-1:0] wr_addr;
  logic            [   WORD_W-1:0] wr_data;
  logic                            rd_en;
  logic            [PI_ADDR_W-1:0] rd_addr;
  logic            [   WORD_W-1:0] rd_data;

  sop_pattern_setup u_setup (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cmd_valid(i_cmd_valid),
      .o_cmd_ready(o_cmd_ready),
      .i_cmd_buf  (i_cmd_buf),
      .i_cmd_job  (i_cmd_job),
      .o_done     (done),
      .o_done_buf (done_buf),
      .o_params   (setup_params),
      .o_wr_en    (wr_en),
      .o_wr_addr  (wr_addr),
      .o_wr_data  (wr_data)
  );

  // per-buffer parameters, one clock gate per buffer
  for (genvar buffer = 0; buffer < NUM_BUFS; buffer++) begin : g_params
    logic            params_clk;
    pattern_params_t params_r;

    sop_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (done && done_buf == BUF_W'(buffer)),
        .i_test_en(1'b0),
        .o_clk    (params_clk)
    );

    always_ff @(posedge params_clk) begin
      params_r <= setup_params;
    end

    assign params[buffer] = params_r;
  end

  sop_ram_1r1w #(
      .DEPTH(PI_DEPTH),
      .WIDTH(WORD_W)
  ) u_pi_table (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_wr_mask('1),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  sop_pattern_stream u_stream (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dec_start      (i_dec_start),
      .i_dec_buf        (i_dec_buf),
      .o_buf            (stream_buf),
      .i_params         (params[stream_buf]),
      .o_rd_en          (rd_en),
      .o_rd_addr        (rd_addr),
      .i_rd_data        (rd_data),
      .o_leaf_type_valid(o_leaf_type_valid),
      .o_leaf_type      (o_leaf_type),
      .i_leaf_type_pop  (i_leaf_type_pop)
  );

  assign o_done = done;

  // setup in progress, for checking the host
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_busy_r <= 1'b0;
    end else if (i_cmd_valid && o_cmd_ready) begin
      setup_busy_r <= 1'b1;
    end else if (done) begin
      setup_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cmd_valid && o_cmd_ready) begin
      setup_buf_r <= i_cmd_buf;
    end
  end

`ifndef SYNTHESIS
  a_no_decode_during_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_start && setup_busy_r && !done |-> i_dec_buf != setup_buf_r);
`endif

endmodule
