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
    // Z and the column words come with the load settings and are taken from there
    /* verilator lint_off UNUSEDSIGNAL */
    input  load_cfg_t                     i_setup_load_cfg,
    input  dec_cfg_t                      i_setup_dec_cfg,
    input  out_cfg_t                      i_setup_out_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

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

  // what a CB carries from the setup to its decode
  typedef struct packed {
    logic [REGION_W-1:0]   base;
    logic [REGION_W:0]     limit;
    logic [Z_W-1:0]        z;
    logic [KP_W-1:0]       kp;
    logic [KP_W-1:0]       k;
    logic [NCB_W-1:0]      ncb;
    logic [COL_W-1:0]      cols;
    logic                  bg2;
    logic [SET_W-1:0]      set;
    logic [LAYER_W-1:0]    layers;
    logic [ITER_W-1:0]     iter_max;
    logic [INFO_COL_W-1:0] info_cols;
    crc_e                  crc;
    logic [KP_W-1:0]       length;
  } cb_t;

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
  cb_t comb_r;
  cb_t setup_cb;
  logic comb_clk;

  // load, decode and readout stage
  logic app_valid_r;
  logic load_start_r;
  logic load_busy_r;
  logic dec_start_r;
  cb_t app_r;
  logic app_clk;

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

  always_comb begin
    setup_cb.base      = i_setup_load_cfg.base;
    setup_cb.limit     = i_setup_region_end;
    setup_cb.z         = i_setup_load_cfg.z;
    setup_cb.kp        = i_setup_load_cfg.kp;
    setup_cb.k         = i_setup_load_cfg.k;
    setup_cb.ncb       = i_setup_load_cfg.ncb;
    setup_cb.cols      = i_setup_load_cfg.cols;
    setup_cb.bg2       = i_setup_dec_cfg.bg2;
    setup_cb.set       = i_setup_dec_cfg.set;
    setup_cb.layers    = i_setup_dec_cfg.layers;
    setup_cb.iter_max  = i_setup_dec_cfg.iter_max;
    setup_cb.info_cols = i_setup_dec_cfg.info_cols;
    setup_cb.crc       = i_setup_out_cfg.crc;
    setup_cb.length    = i_setup_out_cfg.length;
  end

  sop_clock_gate u_comb_gate (
      .i_clk    (i_clk),
      .i_en     (enter),
      .i_test_en(1'b0),
      .o_clk    (comb_clk)
  );

  always_ff @(posedge comb_clk) begin
    comb_new_r   <= !i_setup_combine;
    comb_tag_r   <= i_setup_tag;
    comb_words_r <= i_setup_region_words;
    comb_r       <= setup_cb;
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

  sop_clock_gate u_app_gate (
      .i_clk    (i_clk),
      .i_en     (app_enter),
      .i_test_en(1'b0),
      .o_clk    (app_clk)
  );

  always_ff @(posedge app_clk) begin
    app_r <= comb_r;
  end

  // region of the load running next cycle against the waiting descriptor's region
  assign loader_base = app_enter ? {1'b0, comb_r.base} : {1'b0, app_r.base};
  assign loader_end = app_enter ? comb_r.limit : app_r.limit;
  assign load_busy_nxt = app_enter || (load_busy_r && !i_load_done);
  assign overlap = {1'b0, i_setup_load_cfg.base} < loader_end && loader_base < i_setup_region_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overlap_wait_r <= 1'b0;
    end else begin
      overlap_wait_r <= load_busy_nxt && overlap;
    end
  end

  assign o_rcv_valid  = i_rst_n && comb_valid_r && comb_job_r;
  assign o_comb_start = i_rst_n && comb_start_r;
  assign o_comb_new   = comb_new_r;
  assign o_comb_base  = comb_r.base;
  assign o_comb_words = comb_words_r;
  assign o_load_start = i_rst_n && load_start_r;
  assign o_dec_start  = i_rst_n && dec_start_r;

  always_comb begin
    o_load_cfg.base     = app_r.base;
    o_load_cfg.z        = app_r.z;
    o_load_cfg.words    = GROUP_W'((app_r.z + Z_W'(GROUP_LANES - 1)) >> 5);
    o_load_cfg.cols     = app_r.cols;
    o_load_cfg.kp       = app_r.kp;
    o_load_cfg.k        = app_r.k;
    o_load_cfg.ncb      = app_r.ncb;

    o_dec_cfg.bg2       = app_r.bg2;
    o_dec_cfg.set       = app_r.set;
    o_dec_cfg.z         = app_r.z;
    o_dec_cfg.layers    = app_r.layers;
    o_dec_cfg.iter_max  = app_r.iter_max;
    o_dec_cfg.info_cols = app_r.info_cols;

    o_out_cfg.z         = app_r.z;
    o_out_cfg.kp        = app_r.kp;
    o_out_cfg.crc       = app_r.crc;
    o_out_cfg.length    = app_r.length;
  end
  assign o_combine_busy = comb_valid_r;
  assign o_decode_busy  = app_valid_r;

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
      {1'b0, o_comb_base} >= app_r.limit || {1'b0, app_r.base} >= comb_r.limit);
  a_idle_after_reset :
  assert property (@(posedge i_clk) $rose(
      i_rst_n
  ) |-> !o_rcv_valid && !o_comb_start && !o_load_start && !o_dec_start && !o_token_push);
`endif

endmodule
