module tb_core_scoreboard
  import sop_ldpc_pkg::*;
();

  localparam int CYCLES = 200000;
  localparam int DEGREE_LIMIT = 8;

  logic clk;
  logic rst_n;
  logic dec_start;
  dec_cfg_t dec_cfg;
  logic load_valid;
  app_load_t load;
  logic edge_valid;
  edge_t edge_out;
  logic [LANES-1:0][APP_W-1:0] shift_data;
  logic [LANES-1:0][APP_W-1:0] lane_app;
  logic parity_ok;
  logic flip;
  logic hd_ready;
  logic track;

  int decodes;
  int full_slots;
  int followed;
  int stalls;

  core_scoreboard_formal dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_dec_start     (dec_start),
      .i_dec_cfg       (dec_cfg),
      .i_load_valid    (load_valid),
      .i_load          (load),
      .i_edge_valid    (edge_valid),
      .i_edge          (edge_out),
      .i_shift_data    (shift_data),
      .i_lane_app      (lane_app),
      .i_lane_parity_ok(parity_ok),
      .i_lane_flip     (flip),
      .i_hd_ready      (hd_ready),
      .i_track         (track)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // The graph model keeps its layer state in variables updated in place, so one
  // edge can draw a column and advance the position within a clock edge.
  /* verilator lint_off BLKSEQ */

  // layer of distinct columns
  logic [COLS-1:0] used;
  int degree;
  int position;
  int layers;
  int layer;
  logic [EDGE_W-1:0] index;

  function automatic logic [COL_W-1:0] fresh_column(logic [COLS-1:0] taken);
    int col;
    col = $urandom % COLS;
    while (taken[col]) begin
      col = (col + 1) % COLS;
    end
    return COL_W'(col);
  endfunction

  task automatic next_edge();
    logic [COL_W-1:0] col;
    if (position == 0) begin
      used   = '0;
      degree = 1 + $urandom % DEGREE_LIMIT;
      if (($urandom % 16) == 0) begin
        degree = DEGREE_MAX;
      end
    end
    col       = fresh_column(used);
    used[col] = 1'b1;
    edge_out.col       <= col;
    edge_out.shift     <= Z_W'($urandom % dec_cfg.z);
    edge_out.index     <= index;
    edge_out.layer     <= LAYER_W'(layer);
    edge_out.pos       <= POS_W'(position);
    edge_out.first     <= (position == 0);
    edge_out.last      <= (position == degree - 1);
    edge_out.iter_last <= (position == degree - 1) && (layer % layers == layers - 1);
    index    = index + 1'b1;
    position = position + 1;
    if (position == degree) begin
      position = 0;
      layer    = layer + 1;
    end
  endtask

  // graph unit, shifter and lanes data
  always @(posedge clk) begin
    shift_data <= {LANES{8'($urandom)}};
    lane_app <= {LANES{8'($urandom)}};
    parity_ok <= ($urandom % 3) == 0;
    flip <= ($urandom % 2) == 0;
    hd_ready <= ($urandom % 4) != 0;
    track <= ($urandom % 8) == 0;
    if (!rst_n || dec_start) begin
      edge_valid <= 1'b0;
      position = 0;
      layer = 0;
      index = '0;
    end else if (dut.graph_stop) begin
      edge_valid <= 1'b0;
    end else if (dut.graph_run_r && (!edge_valid || dut.edge_ready)) begin
      if (($urandom % 5) != 0) begin
        edge_valid <= 1'b1;
        next_edge();
      end else begin
        edge_valid <= 1'b0;
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // code blocks, with loads while idle
  always @(posedge clk) begin
    dec_start  <= 1'b0;
    load_valid <= 1'b0;
    if (rst_n && !dut.busy_r && !dec_start) begin
      if (($urandom % 8) == 0) begin
        dec_start <= 1'b1;
        layers = 4 + $urandom % 3;
        dec_cfg.bg2       <= 1'b0;
        dec_cfg.set       <= '0;
        dec_cfg.z         <= Z_W'(1 + $urandom % LANES);
        dec_cfg.layers    <= LAYER_W'(layers);
        dec_cfg.iter_max  <= ITER_W'(1 + $urandom % 4);
        dec_cfg.info_cols <= INFO_COL_W'(1 + $urandom % INFO_COLS_MAX);
      end else if (($urandom % 2) == 0) begin
        load_valid <= 1'b1;
        load.col   <= COL_W'($urandom % COLS);
        load.group <= '0;
        load.data  <= {GROUP_LANES{8'($urandom)}};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      decodes    <= 0;
      full_slots <= 0;
      followed   <= 0;
      stalls     <= 0;
    end else begin
      if (dut.dec_done) begin
        decodes <= decodes + 1;
      end
      if (dut.u_core.stage_valid_r && dut.u_core.decoding && dut.staged_r.first
          && dut.open_layers_r == 3'd3) begin
        full_slots <= full_slots + 1;
      end
      if (dut.track_write) begin
        followed <= followed + 1;
      end
      if (dut.u_core.stage_valid_r && dut.u_core.decoding && dut.u_core.marked_r[dut.staged_r.col])
      begin
        stalls <= stalls + 1;
      end
    end
  end

  initial begin
    dec_cfg = '0;
    dec_cfg.z = Z_W'(LANES);
    load = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("%0d cycles, %0d decodes, %0d layer starts blocked by three in flight,", CYCLES,
             decodes, full_slots);
    $display("%0d followed edges written back, %0d scoreboard stall cycles", followed, stalls);
    if (decodes == 0 || full_slots == 0 || followed == 0 || stalls == 0) begin
      $display("FAIL: stimulus did not reach every case");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
