module sop_ldpc_shift
  import sop_ldpc_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic [  Z_W-1:0]            i_z,
    input  logic [  Z_W-1:0]            i_delta,
    input  logic [LANES-1:0][APP_W-1:0] i_data,
    output logic                        o_valid,
    output logic [LANES-1:0][APP_W-1:0] o_data
);

  if (SHIFT_LATENCY != 2) begin : g_latency
    $error("the network has exactly two register stages");
  end

  // Lanes below the wrap point (z - delta) take lane i + delta and the lanes from the wrap point
  // up to z take lane i + delta - z, so the rotation is built from two shifts without wrap-around
  // and a merge. A stage moves by 0, 1 or 2 steps from one-hot selects held in flops, which the
  // flow maps to one AO222 per bit, and a lane whose source would lie past the end of the vector
  // keeps its own value because the merge never picks it. The last wrapped stage, a move by 0 or
  // 1, is folded into the merge with its selects gated by the lane masks.
  localparam int STAGES = 6;
  localparam int DIGITS = 3;
  localparam int DIRECT_STEP[STAGES] = '{1, 3, 9, 27, 81, 243};
  localparam int WRAPPED_STEP[STAGES] = '{1, 2, 6, 18, 54, 162};
  localparam int VECTOR_W = LANES * APP_W;

  typedef logic [LANES-1:0][APP_W-1:0] vector_t;
  typedef logic [STAGES-1:0][DIGITS-1:0] select_t;

  // digits of a shift in steps of the given stages, one-hot per stage
  function automatic select_t stage_select(logic [Z_W-1:0] amount, logic wrapped);
    select_t           select;
    logic    [Z_W-1:0] rest;
    logic    [Z_W-1:0] step;

    select = '0;
    rest   = amount;
    for (int k = STAGES - 1; k >= 0; k--) begin
      step = Z_W'(wrapped ? WRAPPED_STEP[k] : DIRECT_STEP[k]);
      if (rest >= 2 * step) begin
        select[k][2] = 1'b1;
        rest = rest - 2 * step;
      end else if (rest >= step) begin
        select[k][1] = 1'b1;
        rest = rest - step;
      end else begin
        select[k][0] = 1'b1;
      end
    end
    return select;
  endfunction

  // lanes whose source one step away lies outside the vector
  function automatic vector_t outside(int step, logic up);
    vector_t lanes;

    for (int i = 0; i < LANES; i++) begin
      lanes[i] = {APP_W{up ? i < step : i + step >= LANES}};
    end
    return lanes;
  endfunction

  // input stage
  logic              valid_r;
  vector_t           data_r;
  logic    [Z_W-1:0] z_r;
  logic    [Z_W-1:0] wrap_r;
  select_t           direct_select_r;
  select_t           wrapped_select_r;

  logic    [Z_W-1:0] wrap;

  assign wrap = i_z - i_delta;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    data_r           <= i_data;
    z_r              <= i_z;
    wrap_r           <= wrap;
    direct_select_r  <= stage_select(i_delta, 1'b0);
    wrapped_select_r <= stage_select(wrap, 1'b1);
  end

  // direct lanes move down by delta
  for (genvar k = 0; k < STAGES; k++) begin : g_direct
    localparam int Step = DIRECT_STEP[k] * APP_W;
    localparam vector_t Keep = outside(DIRECT_STEP[k], 1'b0);

    vector_t in;
    vector_t once;
    vector_t twice;
    vector_t moved;
    vector_t out;

    if (k == 0) begin : g_first
      assign in = data_r;
    end else begin : g_next
      assign in = g_direct[k-1].out;
    end

    if (Step < VECTOR_W) begin : g_once
      assign once = in >> Step;
    end else begin : g_once_outside
      assign once = '0;
    end

    if (2 * Step < VECTOR_W) begin : g_twice
      assign twice = in >> (2 * Step);
    end else begin : g_twice_outside
      assign twice = '0;
    end

    assign moved = ({VECTOR_W{direct_select_r[k][0]}} & in)
                 | ({VECTOR_W{direct_select_r[k][1]}} & once)
                 | ({VECTOR_W{direct_select_r[k][2]}} & twice);
    assign out = (in & Keep) | (moved & ~Keep);
  end

  // wrapped lanes move up by z - delta, the step of one last
  for (genvar k = STAGES - 1; k > 0; k--) begin : g_wrapped
    localparam int Step = WRAPPED_STEP[k] * APP_W;
    localparam vector_t Keep = outside(WRAPPED_STEP[k], 1'b1);

    vector_t in;
    vector_t once;
    vector_t twice;
    vector_t moved;
    vector_t out;

    if (k == STAGES - 1) begin : g_first
      assign in = data_r;
    end else begin : g_next
      assign in = g_wrapped[k+1].out;
    end

    if (Step < VECTOR_W) begin : g_once
      assign once = in << Step;
    end else begin : g_once_outside
      assign once = '0;
    end

    if (2 * Step < VECTOR_W) begin : g_twice
      assign twice = in << (2 * Step);
    end else begin : g_twice_outside
      assign twice = '0;
    end

    assign moved = ({VECTOR_W{wrapped_select_r[k][0]}} & in)
                 | ({VECTOR_W{wrapped_select_r[k][1]}} & once)
                 | ({VECTOR_W{wrapped_select_r[k][2]}} & twice);
    assign out = (in & Keep) | (moved & ~Keep);
  end

  // lane masks from compares split at 32 lanes, shared by every lane
  localparam int PART = 32;
  localparam int PARTS = (LANES + PART - 1) / PART;
  localparam int LOW_W = $clog2(PART);

  logic [PARTS-1:0] wrap_part_above;
  logic [PARTS-1:0] wrap_part_at;
  logic [PARTS-1:0] z_part_above;
  logic [PARTS-1:0] z_part_at;
  logic [ PART-1:0] wrap_low_above;
  logic [ PART-1:0] z_low_above;

  for (genvar p = 0; p < PARTS; p++) begin : g_part
    assign wrap_part_above[p] = wrap_r[Z_W-1:LOW_W] > (Z_W - LOW_W)'(p);
    assign wrap_part_at[p]    = wrap_r[Z_W-1:LOW_W] == (Z_W - LOW_W)'(p);
    assign z_part_above[p]    = z_r[Z_W-1:LOW_W] > (Z_W - LOW_W)'(p);
    assign z_part_at[p]       = z_r[Z_W-1:LOW_W] == (Z_W - LOW_W)'(p);
  end

  for (genvar l = 0; l < PART; l++) begin : g_low
    if (l < PART - 1) begin : g_compare
      assign wrap_low_above[l] = wrap_r[LOW_W-1:0] > LOW_W'(l);
      assign z_low_above[l]    = z_r[LOW_W-1:0] > LOW_W'(l);
    end else begin : g_top
      assign wrap_low_above[l] = 1'b0;
      assign z_low_above[l]    = 1'b0;
    end
  end

  // merge
  vector_t direct;
  vector_t wrapped;
  vector_t merged;

  assign direct  = g_direct[STAGES-1].out;
  assign wrapped = g_wrapped[1].out;

  for (genvar i = 0; i < LANES; i++) begin : g_merge
    logic direct_lane;
    logic below_z;
    logic wrapped_lane;
    logic wrapped_stay;

    assign direct_lane = wrap_part_above[i/PART] || wrap_part_at[i/PART] && wrap_low_above[i%PART];
    assign below_z = z_part_above[i/PART] || z_part_at[i/PART] && z_low_above[i%PART];
    assign wrapped_lane = below_z && !direct_lane;
    assign wrapped_stay = wrapped_lane && wrapped_select_r[0][0];

    if (i == 0) begin : g_bottom
      assign merged[i] = ({APP_W{direct_lane}} & direct[i]) | ({APP_W{wrapped_stay}} & wrapped[i]);
    end else begin : g_upper
      logic wrapped_step;

      assign wrapped_step = wrapped_lane && wrapped_select_r[0][1];
      assign merged[i] = ({APP_W{direct_lane}} & direct[i])
                       | ({APP_W{wrapped_stay}} & wrapped[i])
                       | ({APP_W{wrapped_step}} & wrapped[i-1]);
    end
  end

  // output stage
  logic    valid_rr;
  vector_t data_rr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_rr <= 1'b0;
    end else begin
      valid_rr <= valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    data_rr <= merged;
  end

  assign o_valid = valid_rr;
  assign o_data  = data_rr;

`ifndef SYNTHESIS
  a_delta_below_z :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_delta < i_z);
  a_z_within_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_z <= Z_W'(LANES));
  a_z_at_least_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_z >= Z_W'(2));
`endif

endmodule
