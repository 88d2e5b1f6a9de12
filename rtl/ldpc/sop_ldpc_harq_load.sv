module sop_ldpc_harq_load
  import sop_ldpc_pkg::*;
#(
    parameter int ADDR_W = 13
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_start,
    input load_cfg_t i_cfg,

    // bank slots, planned two cycles and one cycle ahead of the read
    output logic [       1:0]                            o_plan_read,
    output logic [       1:0]                            o_plan_bank,
    output logic                                         o_read,
    output logic [ADDR_W-1:0]                            o_read_addr,
    input  logic [       1:0][HARQ_LANES-1:0][LLR_W-1:0] i_bank_data,

    output logic      o_done,
    output logic      o_app_valid,
    output app_load_t o_app
);

  localparam int SPAN_W = NCB_W + 1;
  localparam int DIFF_W = SPAN_W + 1;
  localparam int COUNT_W = 6;

  // group to plan
  logic                                  l0_valid_r;
  logic      [     COL_W-1:0]            col_r;
  logic      [   GROUP_W-1:0]            group_r;
  logic      [    SPAN_W-1:0]            col_start_r;
  logic      [    SPAN_W-1:0]            group_start_r;
  logic      [    ADDR_W-1:0]            addr_r;
  logic      [    SPAN_W-1:0]            limit_r;
  logic                                  col_last;
  logic                                  l0_last;
  logic                                  l0_read;

  // lane counts below each bound
  logic                                  l1_valid_r;
  logic                                  l1_read_r;
  logic                                  l1_last_r;
  logic                                  l1_punctured_r;
  logic      [     COL_W-1:0]            l1_col_r;
  logic      [   GROUP_W-1:0]            l1_group_r;
  logic      [    ADDR_W-1:0]            l1_addr_r;
  logic      [   COUNT_W-1:0]            l1_below_z_r;
  logic      [   COUNT_W-1:0]            l1_below_kp_r;
  logic      [   COUNT_W-1:0]            l1_below_k_r;
  logic      [   COUNT_W-1:0]            l1_below_ncb_r;

  // lane counts, one cycle later
  logic                                  lc_valid_r;
  logic                                  lc_read_r;
  logic                                  lc_last_r;
  logic                                  lc_punctured_r;
  logic      [     COL_W-1:0]            lc_col_r;
  logic      [   GROUP_W-1:0]            lc_group_r;
  logic      [    ADDR_W-1:0]            lc_addr_r;
  logic      [   COUNT_W-1:0]            lc_below_z_r;
  logic      [   COUNT_W-1:0]            lc_below_kp_r;
  logic      [   COUNT_W-1:0]            lc_below_k_r;
  logic      [   COUNT_W-1:0]            lc_below_ncb_r;

  // lane masks, read issued
  logic                                  l2_valid_r;
  logic                                  l2_read_r;
  logic                                  l2_last_r;
  logic                                  l2_punctured_r;
  logic      [     COL_W-1:0]            l2_col_r;
  logic      [   GROUP_W-1:0]            l2_group_r;
  logic      [    ADDR_W-1:0]            l2_addr_r;
  logic      [   COUNT_W-1:0]            l2_below_z_r;
  logic      [   COUNT_W-1:0]            l2_below_kp_r;
  logic      [   COUNT_W-1:0]            l2_below_k_r;
  logic      [   COUNT_W-1:0]            l2_below_ncb_r;

  // read data returns
  logic                                  l3_valid_r;
  logic                                  l3_bank_r;
  logic                                  l3_last_r;
  logic                                  l3_punctured_r;
  logic      [     COL_W-1:0]            l3_col_r;
  logic      [   GROUP_W-1:0]            l3_group_r;
  logic      [   COUNT_W-1:0]            l3_below_z_r;
  logic      [   COUNT_W-1:0]            l3_below_kp_r;
  logic      [   COUNT_W-1:0]            l3_below_k_r;
  logic      [   COUNT_W-1:0]            l3_below_ncb_r;
  logic      [HARQ_LANES-1:0]            used;
  logic      [HARQ_LANES-1:0]            filler;
  logic      [HARQ_LANES-1:0]            in_region;
  logic      [HARQ_LANES-1:0]            keep;
  logic      [HARQ_LANES-1:0][LLR_W-1:0] data;

  logic                                  out_valid_r;
  logic                                  out_last_r;
  app_load_t                             out_r;
  logic                                  done_r;

  function automatic logic [COUNT_W-1:0] lanes_below(input logic signed [DIFF_W-1:0] bound);
    if (bound < 0) begin
      return '0;
    end else if (bound > $signed(DIFF_W'(HARQ_LANES))) begin
      return COUNT_W'(HARQ_LANES);
    end
    return bound[COUNT_W-1:0];
  endfunction

  function automatic logic [HARQ_LANES-1:0] thermometer(input logic [COUNT_W-1:0] count);
    logic [HARQ_LANES-1:0] mask;
    for (int lane = 0; lane < HARQ_LANES; lane++) begin
      mask[lane] = count > COUNT_W'(lane);
    end
    return mask;
  endfunction

  // walk over columns and groups, one group a cycle
  assign col_last = group_r == i_cfg.words - 1'b1;
  assign l0_last  = col_last && col_r == i_cfg.cols - 1'b1;
  assign l0_read  = col_r >= COL_W'(2) && col_start_r < limit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l0_valid_r <= 1'b0;
    end else if (i_start) begin
      l0_valid_r <= 1'b1;
    end else if (l0_last) begin
      l0_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      col_r         <= '0;
      group_r       <= '0;
      col_start_r   <= '0;
      group_start_r <= '0;
      addr_r        <= ADDR_W'(i_cfg.base);
      limit_r       <= SPAN_W'(i_cfg.ncb) + SPAN_W'({i_cfg.z, 1'b0});
    end else if (l0_valid_r) begin
      if (col_last) begin
        col_r         <= col_r + 1'b1;
        group_r       <= '0;
        col_start_r   <= col_start_r + SPAN_W'(i_cfg.z);
        group_start_r <= col_start_r + SPAN_W'(i_cfg.z);
      end else begin
        group_r       <= group_r + 1'b1;
        group_start_r <= group_start_r + SPAN_W'(HARQ_LANES);
      end
      if (col_r >= COL_W'(2)) begin
        addr_r <= addr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l1_valid_r  <= 1'b0;
      lc_valid_r  <= 1'b0;
      l2_valid_r  <= 1'b0;
      l3_valid_r  <= 1'b0;
      out_valid_r <= 1'b0;
      done_r      <= 1'b0;
    end else begin
      l1_valid_r  <= l0_valid_r;
      lc_valid_r  <= l1_valid_r;
      l2_valid_r  <= lc_valid_r;
      l3_valid_r  <= l2_valid_r;
      out_valid_r <= l3_valid_r;
      done_r      <= out_valid_r && out_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    l1_read_r      <= l0_read;
    l1_last_r      <= l0_last;
    l1_punctured_r <= col_r < COL_W'(2);
    l1_col_r       <= col_r;
    l1_group_r     <= group_r;
    l1_addr_r      <= addr_r;
    l1_below_z_r   <= lanes_below(DIFF_W'(i_cfg.z) - DIFF_W'({group_r, 5'd0}));
    l1_below_kp_r  <= lanes_below(DIFF_W'(i_cfg.kp) - DIFF_W'(group_start_r));
    l1_below_k_r   <= lanes_below(DIFF_W'(i_cfg.k) - DIFF_W'(group_start_r));
    l1_below_ncb_r <= lanes_below(DIFF_W'(limit_r) - DIFF_W'(group_start_r));

    lc_read_r      <= l1_valid_r && l1_read_r;
    lc_last_r      <= l1_last_r;
    lc_punctured_r <= l1_punctured_r;
    lc_col_r       <= l1_col_r;
    lc_group_r     <= l1_group_r;
    lc_addr_r      <= l1_addr_r;
    lc_below_z_r   <= l1_below_z_r;
    lc_below_kp_r  <= l1_below_kp_r;
    lc_below_k_r   <= l1_below_k_r;
    lc_below_ncb_r <= l1_below_ncb_r;

    l2_read_r      <= lc_read_r;
    l2_last_r      <= lc_last_r;
    l2_punctured_r <= lc_punctured_r;
    l2_col_r       <= lc_col_r;
    l2_group_r     <= lc_group_r;
    l2_addr_r      <= lc_addr_r;
    l2_below_z_r   <= lc_below_z_r;
    l2_below_kp_r  <= lc_below_kp_r;
    l2_below_k_r   <= lc_below_k_r;
    l2_below_ncb_r <= lc_below_ncb_r;

    l3_bank_r      <= l2_addr_r[0];
    l3_last_r      <= l2_last_r;
    l3_punctured_r <= l2_punctured_r;
    l3_col_r       <= l2_col_r;
    l3_group_r     <= l2_group_r;
    l3_below_z_r   <= l2_below_z_r;
    l3_below_kp_r  <= l2_below_kp_r;
    l3_below_k_r   <= l2_below_k_r;
    l3_below_ncb_r <= l2_below_ncb_r;
  end

  // reads two cycles and one cycle ahead
  assign o_plan_read[1] = l1_valid_r && l1_read_r;
  assign o_plan_bank[1] = l1_addr_r[0];
  assign o_plan_read[0] = lc_valid_r && lc_read_r;
  assign o_plan_bank[0] = lc_addr_r[0];
  assign o_read = l2_valid_r && l2_read_r;
  assign o_read_addr = l2_addr_r;

  // fillers go first, then the punctured columns and positions past NCB
  always_comb begin
    for (int lane = 0; lane < HARQ_LANES; lane++) begin
      data[lane] = ({LLR_W{!l3_bank_r}} & i_bank_data[0][lane]) | ({LLR_W{l3_bank_r}} & i_bank_data[1][lane]);
    end
  end

  assign used = thermometer(l3_below_z_r);
  assign filler = used & thermometer(l3_below_k_r) & ~thermometer(l3_below_kp_r);
  assign in_region = thermometer(l3_below_ncb_r);
  assign keep = used & ~filler & in_region & {HARQ_LANES{!l3_punctured_r}};

  // the output loads every cycle, the core takes it only while it is valid
  always_ff @(posedge i_clk) begin
    out_last_r  <= l3_last_r;
    out_r.col   <= l3_col_r;
    out_r.group <= l3_group_r;
    for (int lane = 0; lane < HARQ_LANES; lane++) begin
      out_r.data[lane] <= ({APP_W{keep[lane]}} & {{(APP_W - LLR_W) {data[lane][LLR_W-1]}}, data[lane]}) |
          ({APP_W{filler[lane]}} & APP_W'(APP_MAX));
    end
  end

  assign o_app_valid = i_rst_n && out_valid_r;
  assign o_app = out_r;
  assign o_done = done_r;

`ifndef SYNTHESIS
  logic loading_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loading_r <= 1'b0;
    end else if (i_start) begin
      loading_r <= 1'b1;
    end else if (done_r) begin
      loading_r <= 1'b0;
    end
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !loading_r);
  a_cfg_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loading_r && !i_start |-> $stable(
      i_cfg
  ));
  a_cfg_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> i_cfg.words != '0 && i_cfg.cols != '0 && i_cfg.cols <= COL_W'(COLS));
  a_plan_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_plan_read[1] |=> o_plan_read[0] ##1 o_read && o_read_addr[0] == $past(
      o_plan_bank[1], 2
  ));
  a_idle_after_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> !o_app_valid && !o_done && !o_read);
`endif

endmodule
