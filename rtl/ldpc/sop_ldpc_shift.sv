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
  // and a merge. A stage moves by 0, 1 or 2 steps, and a lane whose source would lie past the end
  // of the vector keeps its own value because the merge never picks it. The last wrapped stage,
  // a move by 0 or 1, is folded into the merge with its selects gated by the lane masks.
  localparam int STAGES = 6;
  localparam int DIGITS = 3;
  localparam int DIRECT_STEP[STAGES] = '{1, 3, 9, 27, 81, 243};
  localparam int WRAPPED_STEP[STAGES] = '{1, 2, 6, 18, 54, 162};
  localparam int SELECT_W = 2 * STAGES * DIGITS;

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

  // direct stages of a lane whose source lies inside the vector, always the smallest steps
  function automatic int direct_stages(int lane);
    int count = 0;

    for (int k = 0; k < STAGES; k++) begin
      if (lane + DIRECT_STEP[k] < LANES) count++;
    end
    return count;
  endfunction

  // wrapped stages of a lane whose source lies inside the vector, from stage 1 up
  function automatic int wrapped_stages(int lane);
    int count = 0;

    for (int k = 1; k < STAGES; k++) begin
      if (lane >= WRAPPED_STEP[k]) count++;
    end
    return count;
  endfunction

  function automatic logic [15:0] direct_twice(int lane);
    logic [15:0] twice = '0;

    for (int k = 0; k < STAGES; k++) begin
      twice[k] = lane + 2 * DIRECT_STEP[k] < LANES;
    end
    return twice;
  endfunction

  function automatic logic [15:0] wrapped_twice(int lane);
    logic [15:0] twice = '0;

    for (int k = 1; k < STAGES; k++) begin
      twice[k-1] = lane >= 2 * WRAPPED_STEP[k];
    end
    return twice;
  endfunction

  // input stage
  logic              valid_r;
  vector_t           data_r;
  logic    [Z_W-1:0] z_r;
  logic    [Z_W-1:0] wrap_r;
  select_t           direct_select_nxt;
  select_t           wrapped_select_nxt;

  logic    [Z_W-1:0] wrap;

  assign wrap               = i_z - i_delta;
  assign direct_select_nxt  = stage_select(i_delta, 1'b0);
  assign wrapped_select_nxt = stage_select(wrap, 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    data_r <= i_data;
    z_r    <= i_z;
    wrap_r <= wrap;
  end

  // Every group of lanes has its own copy of the select flops and every lane is its own block in
  // synthesis, so a select net carries at most one group and synthesis puts no buffer tree on it.
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    // the lanes of an upper group have no largest direct stage
    /* verilator lint_off UNUSEDSIGNAL */
    select_t direct_select_r;
    select_t wrapped_select_r;
    /* verilator lint_on UNUSEDSIGNAL */

    sop_ldpc_shift_hold #(
        .WIDTH(SELECT_W)
    ) u_hold (
        .i_clk (i_clk),
        .i_data({direct_select_nxt, wrapped_select_nxt}),
        .o_data({direct_select_r, wrapped_select_r})
    );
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

  // lanes
  vector_t merged;

  for (genvar i = 0; i < LANES; i++) begin : g_lane
    localparam int DirectStages = direct_stages(i);
    localparam int WrappedStages = wrapped_stages(i);
    localparam int DirectPorts = DirectStages > 0 ? DirectStages : 1;
    localparam int WrappedPorts = WrappedStages > 0 ? WrappedStages : 1;

    logic [ DirectPorts-1:0][ APP_W-1:0]            direct_own;
    logic [ DirectPorts-1:0][DIGITS-1:0]            direct_select;
    logic [ DirectPorts-1:0][       1:0][APP_W-1:0] direct_source;
    // stage outputs that no other lane reads, near the ends of the vector
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ DirectPorts-1:0][ APP_W-1:0]            direct;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [WrappedPorts-1:0][ APP_W-1:0]            wrapped_own;
    logic [WrappedPorts-1:0][DIGITS-1:0]            wrapped_select;
    logic [WrappedPorts-1:0][       1:0][APP_W-1:0] wrapped_source;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WrappedPorts-1:0][ APP_W-1:0]            wrapped;
    logic [       APP_W-1:0]                        wrapped_final;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [       APP_W-1:0]                        direct_final;
    logic [       APP_W-1:0]                        wrapped_below;

    // direct sources, the output of the source lane's last stage at or before the previous one
    for (genvar k = 0; k < DirectPorts; k++) begin : g_direct
      if (k < DirectStages) begin : g_stage
        assign direct_select[k] = g_group[i/GROUP_LANES].direct_select_r[k];
        if (k == 0) begin : g_own_input
          assign direct_own[k] = data_r[i];
        end else begin : g_own_previous
          assign direct_own[k] = direct[k-1];
        end

        for (genvar t = 1; t <= 2; t++) begin : g_source
          localparam int Source = i + t * DIRECT_STEP[k];

          if (Source >= LANES) begin : g_outside
            assign direct_source[k][t-1] = '0;
          end else if (k == 0 || direct_stages(Source) == 0) begin : g_input
            assign direct_source[k][t-1] = data_r[Source];
          end else if (direct_stages(Source) >= k) begin : g_previous
            assign direct_source[k][t-1] = g_lane[Source].direct[k-1];
          end else begin : g_last
            assign direct_source[k][t-1] = g_lane[Source].direct[direct_stages(Source)-1];
          end
        end
      end else begin : g_none
        assign direct_own[k]    = '0;
        assign direct_select[k] = '0;
        assign direct_source[k] = '0;
      end
    end

    // wrapped sources, the output of the source lane after the stages above this one
    for (genvar r = 0; r < WrappedPorts; r++) begin : g_wrapped
      if (r < WrappedStages) begin : g_stage
        assign wrapped_select[r] = g_group[i/GROUP_LANES].wrapped_select_r[r+1];
        if (r == WrappedStages - 1) begin : g_own_input
          assign wrapped_own[r] = data_r[i];
        end else begin : g_own_previous
          assign wrapped_own[r] = wrapped[r+1];
        end

        for (genvar t = 1; t <= 2; t++) begin : g_source
          localparam int Source = i - t * WRAPPED_STEP[r+1];

          if (Source < 0) begin : g_outside
            assign wrapped_source[r][t-1] = '0;
          end else if (wrapped_stages(Source) <= r + 1) begin : g_input
            assign wrapped_source[r][t-1] = data_r[Source];
          end else begin : g_previous
            assign wrapped_source[r][t-1] = g_lane[Source].wrapped[r+1];
          end
        end
      end else begin : g_none
        assign wrapped_own[r]    = '0;
        assign wrapped_select[r] = '0;
        assign wrapped_source[r] = '0;
      end
    end

    if (DirectStages > 0) begin : g_direct_final
      assign direct_final = direct[DirectStages-1];
    end else begin : g_direct_final_input
      assign direct_final = data_r[i];
    end

    if (WrappedStages > 0) begin : g_final
      assign wrapped_final = wrapped[0];
    end else begin : g_final_input
      assign wrapped_final = data_r[i];
    end

    if (i == 0) begin : g_bottom
      assign wrapped_below = '0;
    end else begin : g_upper
      assign wrapped_below = g_lane[i-1].wrapped_final;
    end

    sop_ldpc_shift_lane #(
        .DIRECT_STAGES (DirectStages),
        .DIRECT_TWICE  (direct_twice(i)),
        .WRAPPED_STAGES(WrappedStages),
        .WRAPPED_TWICE (wrapped_twice(i)),
        .BOTTOM        (i == 0)
    ) u_lane (
        .i_direct_own    (direct_own),
        .i_direct_select (direct_select),
        .i_direct_source (direct_source),
        .o_direct        (direct),
        .i_wrapped_own   (wrapped_own),
        .i_wrapped_select(wrapped_select),
        .i_wrapped_source(wrapped_source),
        .o_wrapped       (wrapped),
        .i_direct_final  (direct_final),
        .i_wrapped_final (wrapped_final),
        .i_wrapped_below (wrapped_below),
        .i_wrap_above    (wrap_part_above[i/PART]),
        .i_wrap_at       (wrap_part_at[i/PART]),
        .i_wrap_low      (wrap_low_above[i%PART]),
        .i_z_above       (z_part_above[i/PART]),
        .i_z_at          (z_part_at[i/PART]),
        .i_z_low         (z_low_above[i%PART]),
        .i_wrapped_stay  (g_group[i/GROUP_LANES].wrapped_select_r[0][0]),
        .i_wrapped_step  (g_group[i/GROUP_LANES].wrapped_select_r[0][1]),
        .o_data          (merged[i])
    );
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
  a_idle_after_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> !o_valid);
`endif

endmodule
