// kept as its own block, so that synthesis reports the cells of one lane
(* keep_hierarchy *)
module sop_ldpc_lane
  import sop_ldpc_pkg::*;
(
    input logic i_clk,
    input logic i_old_clk,
    input logic i_track_clk,
    input logic i_head_clk,
    input logic i_queued_clk,

    // old record of the layer, loaded before its first edge reaches V
    input logic [RECORD_W-1:0] i_old_record,

    // phase 1, edge at V, the tracking set holds while i_valid is low
    input  logic [APP_W-1:0] i_app,
    input  logic             i_valid,
    input  logic             i_first,
    input  logic             i_old_valid,
    input  logic [POS_W-1:0] i_pos,
    input  logic             i_old_sign,
    output logic [APP_W-1:0] o_v2c,
    output logic             o_parity,

    // phase 2, edge one cycle after P
    input  logic [   POS_W-1:0] i_write_pos,
    input  logic [   APP_W-1:0] i_v2c,
    input  logic                i_hard,
    output logic [RECORD_W-1:0] o_record,
    output logic [   APP_W-1:0] o_app_new,
    output logic                o_flip
);

  localparam int SUM_W = APP_W + 1;
  localparam int MAG_MAX = (1 << MSG_W) - 1;
  localparam logic [MSG_W-1:0] SCALED_MAX = MSG_W'((3 * MAG_MAX) / 4);
  localparam logic [APP_W-1:0] APP_TOP = APP_W'(APP_MAX);
  localparam logic [APP_W-1:0] APP_BOTTOM = APP_W'(-APP_MAX);

  // ripple blocks of at most three bits, which the flow maps at three cells a bit
  localparam int CHUNK = 3;
  localparam int ADD_W = SUM_W - 1;
  localparam int ADD_CHUNKS = (ADD_W + CHUNK - 1) / CHUNK;
  localparam int LESS_CHUNKS = (MSG_W + CHUNK - 1) / CHUNK;
  localparam int SCALE_W = MSG_W - 2;

  // min1 and min2 are kept as floor(3m/4). The scaling is monotonic, so the minima and
  // the position they select give the same C2V messages as unscaled magnitudes would.
  typedef struct packed {
    logic             sign;
    logic [POS_W-1:0] pos;
    logic [MSG_W-1:0] min2;
    logic [MSG_W-1:0] min1;
  } record_t;

  if ($bits(record_t) != RECORD_W) begin : g_record_width
    $error("record fields do not fill RECORD_W");
  end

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

  record_t                 old_r;
  record_t                 track_r;
  record_t                 track_nxt;
  record_t                 head_r;
  record_t                 queued_r;
  logic                    parity_r;
  logic                    parity_nxt;
  logic    [    APP_W-1:0] app_new_r;

  // phase 1
  logic                    old_pick_min2;
  logic    [    MSG_W-1:0] old_mag;
  logic                    old_negative;
  logic    [    SUM_W-1:0] v2c_a;
  logic    [    SUM_W-1:0] v2c_b;
  logic    [ ADD_CHUNKS:0] v2c_carry;
  logic    [    SUM_W-1:0] v2c_sum;
  logic                    v2c_negative;
  logic    [    APP_W-1:0] folded;
  logic    [    MSG_W-1:0] mag;
  logic    [      MSG_W:0] mag_carry;
  logic                    mag_over;
  logic    [    MSG_W-1:0] scaled;
  logic                    scaled_carry;
  logic    [    MSG_W-1:0] scaled_mag;
  logic    [LESS_CHUNKS:0] below_min1_chain;
  logic    [LESS_CHUNKS:0] below_min2_chain;
  logic                    below_min1;
  logic                    below_min2;
  logic    [    MSG_W-1:0] min2_kept;

  // phase 2
  logic                    pick_min2;
  logic    [    MSG_W-1:0] new_mag;
  logic                    new_negative;
  logic    [    SUM_W-1:0] app_a;
  logic    [    SUM_W-1:0] app_b;
  logic    [ ADD_CHUNKS:0] app_carry;
  logic    [    SUM_W-1:0] app_sum;

  // old record
  always_ff @(posedge i_old_clk) begin
    old_r <= i_old_record;
  end

  // old C2V, zero in the first iteration whatever the stale record and sign hold
  assign old_pick_min2 = i_pos == old_r.pos;

  sop_ldpc_lane_select #(
      .WIDTH(MSG_W)
  ) u_old_mag (
      .i_a     (old_r.min1),
      .i_take_a(i_old_valid && !old_pick_min2),
      .i_b     (old_r.min2),
      .i_take_b(i_old_valid && old_pick_min2),
      .o_out   (old_mag)
  );

  assign old_negative = i_old_valid && (old_r.sign ^ i_old_sign);

  // V2C = APP - C2V_old, a positive C2V subtracted by inverted operand and carry in
  assign v2c_a = {i_app[APP_W-1], i_app};
  assign v2c_b = {{(SUM_W - MSG_W) {!old_negative}}, old_mag ^ {MSG_W{!old_negative}}};
  assign v2c_carry[0] = !old_negative;

  for (genvar c = 0; c < ADD_CHUNKS; c++) begin : g_v2c_add
    localparam int LSB = c * CHUNK;
    localparam int WIDTH = (ADD_W - LSB < CHUNK) ? ADD_W - LSB : CHUNK;

    sop_ldpc_lane_ripple #(
        .WIDTH(WIDTH)
    ) u_ripple (
        .i_a    (v2c_a[LSB+:WIDTH]),
        .i_b    (v2c_b[LSB+:WIDTH]),
        .i_carry(v2c_carry[c]),
        .o_sum  (v2c_sum[LSB+:WIDTH]),
        .o_carry(v2c_carry[c+1])
    );
  end

  assign v2c_sum[SUM_W-1] = v2c_a[SUM_W-1] ^ v2c_b[SUM_W-1] ^ v2c_carry[ADD_CHUNKS];
  assign v2c_negative = v2c_sum[SUM_W-1];

  // |V2C| as the folded sum plus one for a negative sum, clamped at 2^MSG_W - 1
  assign folded = v2c_sum[APP_W-1:0] ^ {APP_W{v2c_negative}};
  assign mag_carry[0] = v2c_negative;

  for (genvar i = 0; i < MSG_W; i++) begin : g_increment
    assign mag[i] = folded[i] ^ mag_carry[i];
    assign mag_carry[i+1] = folded[i] && mag_carry[i];
  end

  assign mag_over = folded[APP_W-1:MSG_W] != '0 || mag_carry[MSG_W];

  // floor(3m/4) as bits 2 and up of m + 2m, whose bit 0 never carries
  sop_ldpc_lane_ripple #(
      .WIDTH(SCALE_W)
  ) u_scale (
      .i_a    (mag[MSG_W-1:2]),
      .i_b    (mag[MSG_W-2:1]),
      .i_carry(mag[1] && mag[0]),
      .o_sum  (scaled[SCALE_W-1:0]),
      .o_carry(scaled_carry)
  );

  assign scaled[MSG_W-2] = mag[MSG_W-1] ^ scaled_carry;
  assign scaled[MSG_W-1] = mag[MSG_W-1] && scaled_carry;
  assign scaled_mag = mag_over ? SCALED_MAX : scaled;

  // min tracking, the first edge of a layer starts from the maximum and takes the position
  assign below_min1_chain[0] = 1'b0;
  assign below_min2_chain[0] = 1'b0;

  for (genvar c = 0; c < LESS_CHUNKS; c++) begin : g_compare
    localparam int LSB = c * CHUNK;
    localparam int WIDTH = (MSG_W - LSB < CHUNK) ? MSG_W - LSB : CHUNK;

    sop_ldpc_lane_less #(
        .WIDTH(WIDTH)
    ) u_less_min1 (
        .i_a   (scaled_mag[LSB+:WIDTH]),
        .i_b   (track_r.min1[LSB+:WIDTH]),
        .i_less(below_min1_chain[c]),
        .o_less(below_min1_chain[c+1])
    );

    sop_ldpc_lane_less #(
        .WIDTH(WIDTH)
    ) u_less_min2 (
        .i_a   (scaled_mag[LSB+:WIDTH]),
        .i_b   (track_r.min2[LSB+:WIDTH]),
        .i_less(below_min2_chain[c]),
        .o_less(below_min2_chain[c+1])
    );
  end

  assign below_min1 = i_first || (i_valid && below_min1_chain[LESS_CHUNKS]);
  assign below_min2 = i_valid && below_min2_chain[LESS_CHUNKS];

  sop_ldpc_lane_select #(
      .WIDTH(MSG_W + POS_W)
  ) u_min1 (
      .i_a     ({i_pos, scaled_mag}),
      .i_take_a(below_min1),
      .i_b     ({track_r.pos, track_r.min1}),
      .i_take_b(!below_min1),
      .o_out   ({track_nxt.pos, track_nxt.min1})
  );

  sop_ldpc_lane_select #(
      .WIDTH(MSG_W)
  ) u_min2 (
      .i_a     (scaled_mag),
      .i_take_a(!below_min1 && below_min2),
      .i_b     (track_r.min2),
      .i_take_b(!below_min1 && !below_min2),
      .o_out   (min2_kept)
  );

  assign track_nxt.min2 = (track_r.min1 & {MSG_W{below_min1}}) | min2_kept | {MSG_W{i_first}};
  assign track_nxt.sign = (track_r.sign && !i_first) ^ (i_valid && v2c_negative);

  assign parity_nxt = (parity_r && !i_first) ^ i_app[APP_W-1];

  always_ff @(posedge i_track_clk) begin
    track_r  <= track_nxt;
    parity_r <= parity_nxt;
  end

  assign o_v2c = saturate(v2c_sum);
  assign o_parity = parity_nxt;

  // Finished layers pass from the tracking set through the queue to the head. The queue
  // loads track_nxt, which equals track_r while i_valid is low, so that a layer can enter
  // it at its last V as well as later, without a per-lane select.
  always_ff @(posedge i_queued_clk) begin
    queued_r <= track_nxt;
  end

  always_ff @(posedge i_head_clk) begin
    head_r <= queued_r;
  end

  // phase 2, the head layer's record goes to the record memory as well
  assign pick_min2 = i_write_pos == head_r.pos;

  sop_ldpc_lane_select #(
      .WIDTH(MSG_W)
  ) u_new_mag (
      .i_a     (head_r.min1),
      .i_take_a(!pick_min2),
      .i_b     (head_r.min2),
      .i_take_b(pick_min2),
      .o_out   (new_mag)
  );

  // APP_new = V2C + C2V_new, a negative C2V added by inverted operand and carry in
  assign new_negative = head_r.sign ^ i_v2c[APP_W-1];
  assign app_a = {i_v2c[APP_W-1], i_v2c};
  assign app_b = {{(SUM_W - MSG_W) {new_negative}}, new_mag ^ {MSG_W{new_negative}}};
  assign app_carry[0] = new_negative;

  for (genvar c = 0; c < ADD_CHUNKS; c++) begin : g_app_add
    localparam int LSB = c * CHUNK;
    localparam int WIDTH = (ADD_W - LSB < CHUNK) ? ADD_W - LSB : CHUNK;

    sop_ldpc_lane_ripple #(
        .WIDTH(WIDTH)
    ) u_ripple (
        .i_a    (app_a[LSB+:WIDTH]),
        .i_b    (app_b[LSB+:WIDTH]),
        .i_carry(app_carry[c]),
        .o_sum  (app_sum[LSB+:WIDTH]),
        .o_carry(app_carry[c+1])
    );
  end

  assign app_sum[SUM_W-1] = app_a[SUM_W-1] ^ app_b[SUM_W-1] ^ app_carry[ADD_CHUNKS];

  always_ff @(posedge i_clk) begin
    app_new_r <= saturate(app_sum);
  end

  assign o_record = head_r;
  assign o_app_new = app_new_r;
  assign o_flip = app_sum[SUM_W-1] ^ i_hard;

endmodule
