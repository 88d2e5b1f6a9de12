module sop_ldpc_host_seq
  import sop_ldpc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // checked descriptor from the setup
    input  logic                          i_setup_valid,
    output logic                          o_setup_take,
    input  logic                          i_setup_bad,
    input  logic                          i_setup_packet,
    input  logic                          i_setup_combine,
    input  logic      [        TAG_W-1:0] i_setup_tag,
    input  logic      [REGION_WORD_W-1:0] i_setup_region_words,
    input  logic      [       REGION_W:0] i_setup_region_end,
    input  load_cfg_t                     i_setup_load_cfg,
    input  dec_cfg_t                      i_setup_dec_cfg,
    input  out_cfg_t                      i_setup_out_cfg,

    // combine stage
    output logic                     o_rcv_valid,
    input  logic                     i_rcv_ready,
    input  logic                     i_rcv_done,
    input  logic                     i_rcv_length_error,
    output logic                     o_comb_start,
    output logic                     o_comb_new,
    output logic [     REGION_W-1:0] o_comb_base,
    output logic [REGION_WORD_W-1:0] o_comb_words,
    input  logic                     i_comb_done,

    // load, decode and readout stage
    output logic      o_load_start,
    output load_cfg_t o_load_cfg,
    input  logic      i_load_done,
    output logic      o_dec_start,
    output dec_cfg_t  o_dec_cfg,
    output out_cfg_t  o_out_cfg,
    input  logic      i_dec_done,

    // result tokens in descriptor order
    output logic                o_token_push,
    output logic    [TAG_W-1:0] o_token_tag,
    output status_e             o_token_status,
    input  logic                i_token_full,

    output logic o_combine_busy,
    output logic o_decode_busy
);

  // combine stage
  logic comb_valid_r;
  logic comb_bad_r;
  logic comb_new_r;
  logic comb_job_r;
  logic comb_start_r;
  logic rcv_done_r;
  logic length_error_r;
  logic comb_done_r;
  logic [TAG_W-1:0] comb_tag_r;
  logic [REGION_WORD_W-1:0] comb_words_r;
  logic [REGION_W:0] comb_end_r;
  load_cfg_t comb_load_r;
  dec_cfg_t comb_dec_r;
  out_cfg_t comb_out_r;

  // load, decode and readout stage
  logic app_valid_r;
  logic load_start_r;
  logic load_busy_r;
  logic dec_start_r;
  logic [REGION_W:0] app_end_r;
  load_cfg_t app_load_r;
  dec_cfg_t app_dec_r;
  out_cfg_t app_out_r;

  logic overlap_wait_r;
  logic [REGION_W:0] loader_base;
  logic [REGION_W:0] loader_end;
  logic load_busy_nxt;
  logic overlap;

  logic enter;
  logic direct_bad;
  logic rcv_fire;
  logic finished;
  logic error_exit;
  logic app_enter;

  // a good CB waits for a load from an overlapping region, an error never waits
  assign enter = i_setup_valid && !comb_valid_r && i_setup_packet
      && (i_setup_bad || !overlap_wait_r);
  // a rejected descriptor without a packet goes straight to the result order
  assign direct_bad = i_setup_valid && !comb_valid_r && !i_setup_packet && !i_token_full;
  assign rcv_fire = o_rcv_valid && i_rcv_ready;
  assign o_setup_take = rcv_fire || direct_bad;

  assign finished = comb_valid_r && !comb_job_r && rcv_done_r && (comb_bad_r || comb_done_r);
  assign error_exit = finished && (comb_bad_r || length_error_r) && !i_token_full;
  assign app_enter = finished && !comb_bad_r && !length_error_r && !app_valid_r && !i_token_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comb_valid_r   <= 1'b0;
      comb_bad_r     <= 1'b0;
      comb_job_r     <= 1'b0;
      comb_start_r   <= 1'b0;
      rcv_done_r     <= 1'b0;
      length_error_r <= 1'b0;
      comb_done_r    <= 1'b0;
    end else begin
      comb_start_r <= enter && !i_setup_bad;
      if (enter) begin
        comb_valid_r   <= 1'b1;
        comb_bad_r     <= i_setup_bad;
        comb_job_r     <= 1'b1;
        rcv_done_r     <= 1'b0;
        length_error_r <= 1'b0;
        comb_done_r    <= 1'b0;
      end else if (error_exit || app_enter) begin
        comb_valid_r <= 1'b0;
      end
      if (rcv_fire) begin
        comb_job_r <= 1'b0;
      end
      if (i_rcv_done) begin
        rcv_done_r     <= 1'b1;
        length_error_r <= i_rcv_length_error;
      end
      if (i_comb_done) begin
        comb_done_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (enter) begin
      comb_new_r   <= !i_setup_combine;
      comb_tag_r   <= i_setup_tag;
      comb_words_r <= i_setup_region_words;
      comb_end_r   <= i_setup_region_end;
      comb_load_r  <= i_setup_load_cfg;
      comb_dec_r   <= i_setup_dec_cfg;
      comb_out_r   <= i_setup_out_cfg;
    end
  end

  // tokens leave the combine stage in descriptor order
  always_comb begin
    o_token_push   = direct_bad || error_exit || app_enter;
    o_token_tag    = direct_bad ? i_setup_tag : comb_tag_r;
    o_token_status = STATUS_PASS;
    if (direct_bad || (error_exit && comb_bad_r)) begin
      o_token_status = STATUS_BAD;
    end else if (error_exit) begin
      o_token_status = STATUS_LENGTH;
    end
  end

  // load, decode and readout
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      app_valid_r  <= 1'b0;
      load_start_r <= 1'b0;
      load_busy_r  <= 1'b0;
      dec_start_r  <= 1'b0;
    end else begin
      load_start_r <= app_enter;
      dec_start_r  <= load_busy_r && i_load_done;
      if (app_enter) begin
        app_valid_r <= 1'b1;
        load_busy_r <= 1'b1;
      end else begin
        if (load_busy_r && i_load_done) begin
          load_busy_r <= 1'b0;
        end
        if (app_valid_r && !load_busy_r && !dec_start_r && i_dec_done) begin
          app_valid_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (app_enter) begin
      app_end_r  <= comb_end_r;
      app_load_r <= comb_load_r;
      app_dec_r  <= comb_dec_r;
      app_out_r  <= comb_out_r;
    end
  end

  // region of the load running next cycle against the waiting descriptor's region
  assign loader_base = app_enter ? {1'b0, comb_load_r.base} : {1'b0, app_load_r.base};
  assign loader_end = app_enter ? comb_end_r : app_end_r;
  assign load_busy_nxt = app_enter || (load_busy_r && !i_load_done);
  assign overlap = {1'b0, i_setup_load_cfg.base} < loader_end && loader_base < i_setup_region_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overlap_wait_r <= 1'b0;
    end else begin
      overlap_wait_r <= load_busy_nxt && overlap;
    end
  end

  assign o_rcv_valid = i_rst_n && comb_valid_r && comb_job_r;
  assign o_comb_start = i_rst_n && comb_start_r;
  assign o_comb_new = comb_new_r;
  assign o_comb_base = comb_load_r.base;
  assign o_comb_words = comb_words_r;
  assign o_load_start = i_rst_n && load_start_r;
  assign o_load_cfg = app_load_r;
  assign o_dec_start = i_rst_n && dec_start_r;
  assign o_dec_cfg = app_dec_r;
  assign o_out_cfg = app_out_r;
  assign o_combine_busy = comb_valid_r;
  assign o_decode_busy = app_valid_r;

`ifndef SYNTHESIS
  a_rcv_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rcv_valid && !i_rcv_ready |=> o_rcv_valid);
  a_rcv_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rcv_done |-> comb_valid_r && !rcv_done_r && (!comb_job_r || rcv_fire));
  a_comb_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_comb_done |-> comb_valid_r && !comb_bad_r && !comb_done_r && !comb_start_r);
  a_load_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_done |-> load_busy_r);
  a_dec_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_done |-> app_valid_r && !load_busy_r && !dec_start_r);
  a_load_cfg_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_busy_r && !load_start_r |-> $stable(
      o_load_cfg
  ));
  a_dec_cfg_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) app_valid_r && !load_start_r |-> $stable(
      o_dec_cfg
  ) && $stable(
      o_out_cfg
  ));
  a_one_token_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {direct_bad, error_exit, app_enter}
  ));
  a_token_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_token_push |-> !i_token_full);
  a_no_overlap_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_comb_start && load_busy_r |->
      {1'b0, o_comb_base} >= app_end_r || {1'b0, app_load_r.base} >= comb_end_r);
`endif

endmodule
