// original and mutated lane side by side, fed the same inputs and related old records
module sop_ldpc_m21_miter (
    input        i_clk,
    input        i_old_clk,
    input        i_track_clk,
    input        i_head_clk,
    input        i_queued_clk,
    input [17:0] i_old_gold,
    input [17:0] i_old_gate,
    input [ 7:0] i_app,
    input        i_valid,
    input        i_first,
    input        i_old_valid,
    input [ 4:0] i_pos,
    input        i_old_sign,
    input [ 4:0] i_write_pos,
    input [ 7:0] i_v2c,
    input        i_hard
);

  wire [7:0] gold_v2c, gate_v2c, gold_app_new, gate_app_new;
  wire [17:0] gold_record, gate_record;
  wire gold_parity, gate_parity, gold_flip, gate_flip;

  // records match in sign and both minima, and in the index unless the minima are equal
  function related(input [17:0] a, input [17:0] b);
    related = a[17] == b[17] && a[11:0] == b[11:0] && (a[16:12] == b[16:12] || a[11:6] == a[5:0]);
  endfunction

  m21_gold u_gold (
      .i_clk       (i_clk),
      .i_old_clk   (i_old_clk),
      .i_track_clk (i_track_clk),
      .i_head_clk  (i_head_clk),
      .i_queued_clk(i_queued_clk),
      .i_old_record(i_old_gold),
      .i_app       (i_app),
      .i_valid     (i_valid),
      .i_first     (i_first),
      .i_old_valid (i_old_valid),
      .i_pos       (i_pos),
      .i_old_sign  (i_old_sign),
      .o_v2c       (gold_v2c),
      .o_parity    (gold_parity),
      .i_write_pos (i_write_pos),
      .i_v2c       (i_v2c),
      .i_hard      (i_hard),
      .o_record    (gold_record),
      .o_app_new   (gold_app_new),
      .o_flip      (gold_flip)
  );

  m21_gate u_gate (
      .i_clk       (i_clk),
      .i_old_clk   (i_old_clk),
      .i_track_clk (i_track_clk),
      .i_head_clk  (i_head_clk),
      .i_queued_clk(i_queued_clk),
      .i_old_record(i_old_gate),
      .i_app       (i_app),
      .i_valid     (i_valid),
      .i_first     (i_first),
      .i_old_valid (i_old_valid),
      .i_pos       (i_pos),
      .i_old_sign  (i_old_sign),
      .o_v2c       (gate_v2c),
      .o_parity    (gate_parity),
      .i_write_pos (i_write_pos),
      .i_v2c       (i_v2c),
      .i_hard      (i_hard),
      .o_record    (gate_record),
      .o_app_new   (gate_app_new),
      .o_flip      (gate_flip)
  );

  // the record memory returns what the lanes wrote
  always @* begin
    assume (related(i_old_gold, i_old_gate));
    assert (gold_v2c == gate_v2c);
    assert (gold_parity == gate_parity);
    assert (gold_app_new == gate_app_new);
    assert (gold_flip == gate_flip);
    assert (related(gold_record, gate_record));
  end

endmodule
