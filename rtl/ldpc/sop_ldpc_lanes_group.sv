// Kept as its own block in synthesis, so that its copies of the lane controls are not
// merged with those of the other groups.
(* keep_hierarchy *)
module sop_ldpc_lanes_group
  import sop_ldpc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_old_clk,
    input logic i_track_clk,
    input logic i_head_clk,
    input logic i_queued_clk,

    // lane controls one cycle ahead, registered once a group to bound their fan-out
    input logic             i_pre_valid,
    input logic [POS_W-1:0] i_pre_pos,
    input logic             i_pre_first,
    input logic             i_pre_old_valid,
    input logic [POS_W-1:0] i_pre_write_pos,

    // phase 1
    input  logic [GROUP_LANES-1:0][RECORD_W-1:0] i_old_record,
    input  logic [GROUP_LANES-1:0][   APP_W-1:0] i_app,
    input  logic [GROUP_LANES-1:0]               i_old_sign,
    output logic [GROUP_LANES-1:0][   APP_W-1:0] o_v2c,
    output logic [GROUP_LANES-1:0]               o_parity,

    // phase 2
    input  logic [GROUP_LANES-1:0][   APP_W-1:0] i_v2c,
    input  logic [GROUP_LANES-1:0]               i_hard,
    output logic [GROUP_LANES-1:0][RECORD_W-1:0] o_record,
    output logic [GROUP_LANES-1:0][   APP_W-1:0] o_app_new,
    output logic [GROUP_LANES-1:0]               o_flip
);

  logic             valid_r;
  logic [POS_W-1:0] pos_r;
  logic             first_r;
  logic             old_valid_r;
  logic [POS_W-1:0] write_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_pre_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    pos_r       <= i_pre_pos;
    first_r     <= i_pre_valid && i_pre_first;
    old_valid_r <= i_pre_old_valid;
    write_pos_r <= i_pre_write_pos;
  end

  for (genvar lane = 0; lane < GROUP_LANES; lane++) begin : g_lane
    sop_ldpc_lane u_lane (
        .i_clk       (i_clk),
        .i_old_clk   (i_old_clk),
        .i_track_clk (i_track_clk),
        .i_head_clk  (i_head_clk),
        .i_queued_clk(i_queued_clk),
        .i_old_record(i_old_record[lane]),
        .i_app       (i_app[lane]),
        .i_valid     (valid_r),
        .i_first     (first_r),
        .i_old_valid (old_valid_r),
        .i_pos       (pos_r),
        .i_old_sign  (i_old_sign[lane]),
        .o_v2c       (o_v2c[lane]),
        .o_parity    (o_parity[lane]),
        .i_write_pos (write_pos_r),
        .i_v2c       (i_v2c[lane]),
        .i_hard      (i_hard[lane]),
        .o_record    (o_record[lane]),
        .o_app_new   (o_app_new[lane]),
        .o_flip      (o_flip[lane])
    );
  end

endmodule
