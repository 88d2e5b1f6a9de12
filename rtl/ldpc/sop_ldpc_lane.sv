module sop_ldpc_lane
  import sop_ldpc_pkg::*;
(
    input logic i_clk,
    input logic i_old_clk,
    input logic i_track_clk,
    input logic i_result0_clk,
    input logic i_result1_clk,

    // old record of the layer, loaded before its first edge reaches V
    input logic [RECORD_W-1:0] i_old_record,

    // phase 1, edge at V
    input  logic [APP_W-1:0] i_app,
    input  logic             i_first,
    input  logic             i_old_valid,
    input  logic [POS_W-1:0] i_pos,
    input  logic             i_old_sign,
    output logic [APP_W-1:0] o_v2c,
    output logic             o_parity,

    // phase 2, edge one cycle after P
    input  logic                i_slot,
    input  logic [   POS_W-1:0] i_write_pos,
    input  logic [   APP_W-1:0] i_v2c,
    input  logic                i_hard,
    output logic [RECORD_W-1:0] o_record,
    output logic [   APP_W-1:0] o_app_new,
    output logic                o_flip
);

  localparam int SUM_W = APP_W + 1;
  localparam logic [MSG_W-1:0] MAG_MAX = '1;
  localparam logic [APP_W-1:0] APP_TOP = APP_W'(APP_MAX);
  localparam logic [APP_W-1:0] APP_BOTTOM = APP_W'(-APP_MAX);

  typedef struct packed {
    logic             sign;
    logic [POS_W-1:0] pos;
    logic [MSG_W-1:0] min2;
    logic [MSG_W-1:0] min1;
  } record_t;

  if ($bits(record_t) != RECORD_W) begin : g_record_width
    $error("record fields do not fill RECORD_W");
  end

  // ripple carry, because the flow maps a + operator to a prefix tree
  function automatic logic [SUM_W-1:0] ripple_add(logic [SUM_W-1:0] a, logic [SUM_W-1:0] b,
                                                  logic carry_in);
    logic [SUM_W-1:0] sum;
    logic             carry;
    carry = carry_in;
    for (int i = 0; i < SUM_W; i++) begin
      sum[i] = a[i] ^ b[i] ^ carry;
      carry  = (a[i] & b[i]) | (carry & (a[i] ^ b[i]));
    end
    return sum;
  endfunction

  // floor(3m/4) as bits 2 and up of m + 2m, whose bit 0 never carries
  function automatic logic [MSG_W-1:0] scale(logic [MSG_W-1:0] value);
    logic [MSG_W-1:0] result;
    logic [  MSG_W:0] wide;
    logic             carry;
    wide  = {1'b0, value};
    carry = wide[1] & wide[0];
    for (int i = 2; i <= MSG_W; i++) begin
      result[i-2] = wide[i] ^ wide[i-1] ^ carry;
      carry = (wide[i] & wide[i-1]) | (carry & (wide[i] ^ wide[i-1]));
    end
    result[MSG_W-1] = carry;
    return result;
  endfunction

  // bit compare ripple, a < b
  function automatic logic less(logic [MSG_W-1:0] a, logic [MSG_W-1:0] b);
    logic result;
    result = 1'b0;
    for (int i = 0; i < MSG_W; i++) begin
      result = (a[i] != b[i]) ? b[i] : result;
    end
    return result;
  endfunction

  // clamp to [-APP_MAX, APP_MAX], so -128 becomes -127 as well
  function automatic logic [APP_W-1:0] saturate(logic [SUM_W-1:0] sum);
    if (!sum[SUM_W-1] && sum[SUM_W-2]) begin
      return APP_TOP;
    end
    if (sum[SUM_W-1] && (!sum[SUM_W-2] || sum[SUM_W-3:0] == '0)) begin
      return APP_BOTTOM;
    end
    return sum[APP_W-1:0];
  endfunction

  // min(|sum|, MAG_MAX). A negative sum is folded to |sum| - 1 and incremented
  // by a ripple, which also equals the magnitude of the saturated value.
  function automatic logic [MSG_W-1:0] magnitude(logic [SUM_W-1:0] sum);
    logic             negative;
    logic [SUM_W-1:0] folded;
    logic [MSG_W-1:0] result;
    logic             carry;
    negative = sum[SUM_W-1];
    folded   = sum ^ {SUM_W{negative}};
    if (folded[SUM_W-2:MSG_W] != '0 || (negative && folded[MSG_W-1:1] == '1)) begin
      return MAG_MAX;
    end
    carry = negative;
    for (int i = 0; i < MSG_W; i++) begin
      result[i] = folded[i] ^ carry;
      carry     = folded[i] & carry;
    end
    return result;
  endfunction

  record_t             old_r;
  record_t             track_r;
  record_t             track_nxt;
  record_t             result0_r;
  record_t             result1_r;
  record_t             result;
  logic                parity_r;
  logic                parity_nxt;
  logic    [APP_W-1:0] app_new_r;

  logic                old_pick_min2;
  logic    [MSG_W-1:0] old_min;
  logic    [MSG_W-1:0] old_mag;
  logic                old_negative;
  logic    [SUM_W-1:0] v2c_sum;
  logic                v2c_negative;
  logic    [MSG_W-1:0] mag;
  logic    [MSG_W-1:0] track_min1;
  logic    [MSG_W-1:0] track_min2;
  logic                below_min1;
  logic                below_min2;

  logic                pick_min2;
  logic    [MSG_W-1:0] new_mag;
  logic                new_negative;
  logic    [SUM_W-1:0] app_sum;

  // old record
  always_ff @(posedge i_old_clk) begin
    old_r <= i_old_record;
  end

  // old C2V, zero in the first iteration whatever the stale record and sign hold
  assign old_pick_min2 = i_pos == old_r.pos;
  assign old_min = !i_old_valid ? '0 : old_pick_min2 ? old_r.min2 : old_r.min1;
  assign old_mag = scale(old_min);
  assign old_negative = i_old_valid && (old_r.sign ^ i_old_sign);

  // V2C = APP - C2V_old, the subtraction of a positive C2V by inverted operand and carry in
  assign v2c_sum = ripple_add(
      {i_app[APP_W-1], i_app}, SUM_W'(old_mag) ^ {SUM_W{!old_negative}}, !old_negative
  );
  assign v2c_negative = v2c_sum[SUM_W-1];
  assign mag = magnitude(v2c_sum);

  // min tracking, the first edge of a layer starts from MAG_MAX and takes the position
  assign track_min1 = track_r.min1 | {MSG_W{i_first}};
  assign track_min2 = track_r.min2 | {MSG_W{i_first}};
  assign below_min1 = i_first || less(mag, track_r.min1);
  assign below_min2 = less(mag, track_min2);

  always_comb begin
    track_nxt.min1 = below_min1 ? mag : track_r.min1;
    track_nxt.min2 = below_min1 ? track_min1 : below_min2 ? mag : track_min2;
    track_nxt.pos  = below_min1 ? i_pos : track_r.pos;
    track_nxt.sign = (track_r.sign && !i_first) ^ v2c_negative;
  end

  assign parity_nxt = (parity_r && !i_first) ^ i_app[APP_W-1];

  always_ff @(posedge i_track_clk) begin
    track_r  <= track_nxt;
    parity_r <= parity_nxt;
  end

  assign o_v2c = saturate(v2c_sum);
  assign o_parity = parity_nxt;

  // finished layers waiting for phase 2
  always_ff @(posedge i_result0_clk) begin
    result0_r <= track_r;
  end

  always_ff @(posedge i_result1_clk) begin
    result1_r <= track_r;
  end

  // phase 2
  assign result = i_slot ? result1_r : result0_r;
  assign pick_min2 = i_write_pos == result.pos;
  assign new_mag = scale(pick_min2 ? result.min2 : result.min1);
  assign new_negative = result.sign ^ i_v2c[APP_W-1];
  assign app_sum = ripple_add(
      {i_v2c[APP_W-1], i_v2c}, SUM_W'(new_mag) ^ {SUM_W{new_negative}}, new_negative
  );

  always_ff @(posedge i_clk) begin
    app_new_r <= saturate(app_sum);
  end

  assign o_record = result;
  assign o_app_new = app_new_r;
  assign o_flip = app_sum[SUM_W-1] ^ i_hard;

endmodule
