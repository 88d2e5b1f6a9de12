module sop_cfe_est
  import sop_cfe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // candidates from the sequencer
    input  logic               i_cand_valid,
    output logic               o_cand_ready,
    input  cand_t              i_cand,
    input  geom_t              i_cand_geom,
    input  logic  [GAIN_W-1:0] i_gain,

    // mapping
    output logic                    o_map_valid,
    input  logic                    i_map_ready,
    output map_job_t                o_map_job,
    input  logic                    i_bundle_valid,
    output logic                    o_bundle_ready,
    input  logic     [BUNDLE_W-1:0] i_bundle,
    input  logic                    i_bundle_last,

    // pilot memory
    output logic                    o_pilot_rd_en,
    output logic                    o_pilot_rd_buffer,
    output logic        [REG_W-1:0] o_pilot_rd_addr,
    input  pilot_word_t             i_pilot_rd_data,

    // estimate memory, read by the equalizer
    input  logic                       i_est_rd_en,
    input  logic      [EST_ADDR_W-1:0] i_est_rd_addr,
    output est_word_t                  o_est_rd_data,

    // candidates into stage 2
    output logic        o_eq_valid,
    input  logic        i_eq_ready,
    output cand_t       o_eq_cand,
    output est_result_t o_eq_est
);

  localparam int ANTENNAS = 2;
  localparam int CHANNELS = 2 * ANTENNAS;
  localparam int LEFT_W = 3;
  localparam int GF_W = GAIN_W + 5;
  localparam int GF_LOG_W = $clog2(GF_W);
  localparam int NIBBLE_W = 4;
  localparam int MULT_STEPS = RECIP_W / NIBBLE_W;
  localparam int STEP_W = $clog2(MULT_STEPS + 1);
  localparam int PARTIAL_W = GF_W + NIBBLE_W + 1;
  localparam int E_LOG_W = $clog2(PSUM_W);
  localparam int SMOOTH_W = EST_W + 2;
  localparam int PAIR_W = EST_W + 1;
  localparam int PAIRS = PILOTS;
  localparam int EXP_W = 8;
  localparam int RECIPS = 1 << RECIP_IDX_W;

  typedef logic [RECIPS-1:0][RECIP_W-1:0] recip_table_t;

  // round(2^23 / (129 + 2 idx)), the divisor is odd so no value sits halfway
  function automatic recip_table_t recip_values();
    recip_table_t table_out;
    for (int idx = 0; idx < RECIPS; idx++) begin
      table_out[idx] = RECIP_W'(((1 << 24) + 129 + 2 * idx) / (2 * (129 + 2 * idx)));
    end
    return table_out;
  endfunction

  localparam recip_table_t RECIP = recip_values();

  // the summed pilots of one RB per antenna and component, k' = 0 to 2
  typedef logic signed [CHANNELS-1:0][PILOTS-1:0][EST_W-1:0] rb_sum_t;

  // the pair sum across an RB boundary per antenna and component
  typedef logic [CHANNELS-1:0][PAIR_W-1:0] pairs_t;

  typedef logic [NIBBLE_W:0][PARTIAL_W-1:0] mult_terms_t;

  // stage 1 candidate
  logic                           busy_r;
  logic                           failed_r;
  cand_t                          cand_r;
  geom_t                          geom_r;
  logic                           half_r;
  logic                           cand_half_r;
  logic        [        GF_W-1:0] gf_r;
  logic        [        GF_W-1:0] gain_scaled;
  logic                           map_pending_r;
  logic                           cand_take;
  logic                           cand_clk;
  logic                           current_clk;
  logic                           mult_clk;
  logic                           psum_clk;
  logic                           eq_take;

  // pilot reads
  logic        [             2:0] bundle_size;
  logic        [       REG_W-1:0] bundle_base;
  logic                           bundle_take;
  logic        [      LEFT_W-1:0] reg_left_r;
  logic        [       REG_W-1:0] reg_addr_r;
  logic                           bundle_last_r;
  logic        [  DURATION_W-1:0] symbol_r;
  logic        [      LEFT_W-1:0] first_rb_from_r;
  logic                           read_issue;
  logic        [READ_LATENCY-1:0] tag_valid_r;
  logic        [READ_LATENCY-1:0] tag_symbol_first_r;
  logic        [READ_LATENCY-1:0] tag_symbol_last_r;
  logic        [READ_LATENCY-1:0] tag_rb_first_r;
  logic        [READ_LATENCY-1:0] tag_rb_last_r;
  logic        [READ_LATENCY-1:0] tag_cand_last_r;
  logic                           returned;

  // symbol sums
  rb_sum_t                        pilot_in;
  rb_sum_t                        acc_r;
  logic                           acc_full_r;
  logic                           acc_rb_first_r;
  logic                           acc_rb_last_r;
  logic                           acc_cand_last_r;
  logic        [      PSUM_W-1:0] psum_r;
  logic                           psum_done_r;

  // smoothing
  rb_sum_t                        current_r;
  logic                           current_valid_r;
  logic                           current_rb_first_r;
  logic                           current_rb_last_r;
  logic                           current_cand_last_r;
  pairs_t                         previous_r;
  pairs_t                         boundary_pairs;
  rb_sum_t                        smoothed_channels;
  est_word_t                      smoothed;
  logic        [  EST_SLOT_W-1:0] slot_r;
  logic                           est_wr_en;
  logic        [  EST_ADDR_W-1:0] est_wr_addr;
  logic                           words_done_r;

  // estimate memory
  est_word_t                      est_rd_word;
  est_word_t                      est_rd_data_r;

  // gain
  logic        [      PSUM_W-1:0] power;
  logic        [     E_LOG_W-1:0] power_log;
  logic        [ RECIP_IDX_W-1:0] power_index;
  logic        [    GF_LOG_W-1:0] gf_log;
  logic        [        GF_W-1:0] gf_norm_r;
  logic        [    GF_LOG_W-1:0] gf_shift_r;
  logic                           gf_zero_r;
  logic        [     E_LOG_W-1:0] e_r;
  logic        [     RECIP_W-1:0] recip_r;
  logic        [      STEP_W-1:0] mult_left_r;
  mult_terms_t                    mult_terms;
  logic        [   PARTIAL_W-1:0] mult_sum;
  logic        [        GF_W-1:0] product_high_r;
  logic                           product_top;
  logic signed [       EXP_W-1:0] shift_raw;
  logic        [      MANT_W-1:0] mant;
  logic        [     SHIFT_W-1:0] shift;
  logic                           gain_done_r;

  // only the bits below the leading one are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [      PSUM_W-1:0] power_norm;
  /* verilator lint_on UNUSEDSIGNAL */

  // candidate take and hand-over
  assign o_cand_ready = !busy_r;
  assign cand_take    = i_cand_valid && !busy_r;
  assign eq_take      = o_eq_valid && i_eq_ready;

  always_comb begin
    case (i_cand_geom.duration)
      2'd1:    gain_scaled = (GF_W'(i_gain) << 4) + (GF_W'(i_gain) << 1);
      2'd2:    gain_scaled = (GF_W'(i_gain) << 3) + GF_W'(i_gain);
      default: gain_scaled = (GF_W'(i_gain) << 2) + (GF_W'(i_gain) << 1);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r        <= 1'b0;
      failed_r      <= 1'b0;
      half_r        <= 1'b0;
      cand_half_r   <= 1'b0;
      map_pending_r <= 1'b0;
    end else begin
      if (cand_take) begin
        busy_r        <= 1'b1;
        failed_r      <= (i_cand.err != ERR_NONE);
        map_pending_r <= (i_cand.err == ERR_NONE);
        if (i_cand.err == ERR_NONE) begin
          cand_half_r <= half_r;
          half_r      <= !half_r;
        end
      end else begin
        if (eq_take) begin
          busy_r <= 1'b0;
        end
        if (i_map_ready) begin
          map_pending_r <= 1'b0;
        end
      end
    end
  end

  // wide registers that load now and then are clocked through gates, not hold muxes
  sop_clock_gate u_cand_gate (
      .i_clk    (i_clk),
      .i_en     (cand_take),
      .i_test_en(1'b0),
      .o_clk    (cand_clk)
  );

  always_ff @(posedge cand_clk) begin
    cand_r <= i_cand;
    geom_r <= i_cand_geom;
    gf_r   <= gain_scaled;
  end

  assign o_map_valid         = map_pending_r;
  assign o_map_job.geom      = geom_r;
  assign o_map_job.first_cce = cand_r.first_cce;
  assign o_map_job.al_log    = cand_r.al_log;

  // pilot reads of one bundle, REGs bundle L to bundle L + L - 1, L = 6 when not interleaved
  always_comb begin
    case (geom_r.interleaved ? geom_r.bundle : SIZE_6)
      SIZE_2: begin
        bundle_size = 3'd2;
        bundle_base = REG_W'(i_bundle) << 1;
      end
      SIZE_3: begin
        bundle_size = 3'd3;
        bundle_base = REG_W'(i_bundle) + (REG_W'(i_bundle) << 1);
      end
      default: begin
        bundle_size = 3'd6;
        bundle_base = (REG_W'(i_bundle) << 1) + (REG_W'(i_bundle) << 2);
      end
    endcase
  end

  assign o_bundle_ready = busy_r && (reg_left_r <= LEFT_W'(1));
  assign bundle_take    = i_bundle_valid && o_bundle_ready;
  assign read_issue     = (reg_left_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_left_r <= '0;
    end else if (bundle_take) begin
      reg_left_r <= bundle_size;
    end else if (read_issue) begin
      reg_left_r <= reg_left_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cand_take) begin
      symbol_r <= '0;
    end else if (read_issue) begin
      symbol_r <= (symbol_r == geom_r.duration - 1'b1) ? '0 : symbol_r + 1'b1;
    end
    if (bundle_take) begin
      reg_addr_r      <= bundle_base;
      bundle_last_r   <= i_bundle_last;
      first_rb_from_r <= bundle_size - LEFT_W'(geom_r.duration);
    end else if (read_issue) begin
      reg_addr_r <= reg_addr_r + 1'b1;
    end
  end

  assign o_pilot_rd_en     = read_issue;
  assign o_pilot_rd_buffer = cand_r.buffer;
  assign o_pilot_rd_addr   = reg_addr_r;

  // read tags, READ_LATENCY cycles deep
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
    end else begin
      tag_valid_r <= {tag_valid_r[READ_LATENCY-2:0], read_issue};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_symbol_first_r <= {tag_symbol_first_r[READ_LATENCY-2:0], symbol_r == '0};
    tag_symbol_last_r <= {tag_symbol_last_r[READ_LATENCY-2:0], symbol_r == geom_r.duration - 1'b1};
    tag_rb_first_r <= {tag_rb_first_r[READ_LATENCY-2:0], reg_left_r > first_rb_from_r};
    tag_rb_last_r <= {tag_rb_last_r[READ_LATENCY-2:0], reg_left_r <= LEFT_W'(geom_r.duration)};
    tag_cand_last_r <= {
      tag_cand_last_r[READ_LATENCY-2:0], bundle_last_r && reg_left_r == LEFT_W'(1)
    };
  end

  assign returned = tag_valid_r[READ_LATENCY-1];

  // sum over the CORESET symbols
  always_comb begin
    for (int pilot = 0; pilot < PILOTS; pilot++) begin
      pilot_in[0][pilot] = EST_W'(i_pilot_rd_data.ant0[pilot].re);
      pilot_in[1][pilot] = EST_W'(i_pilot_rd_data.ant0[pilot].im);
      pilot_in[2][pilot] = EST_W'(i_pilot_rd_data.ant1[pilot].re);
      pilot_in[3][pilot] = EST_W'(i_pilot_rd_data.ant1[pilot].im);
    end
  end

  // the REGs of one RB return in consecutive cycles and their sum is used in the cycle after
  // the last, so the sum is updated every cycle without a hold
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_acc_channel
    for (genvar pilot = 0; pilot < PILOTS; pilot++) begin : g_acc_pilot
      logic [EST_W-1:0] kept;
      logic [EST_W-1:0] acc_sum;

      assign kept = tag_symbol_first_r[READ_LATENCY-1] ? '0 : acc_r[channel][pilot];

      sop_cfe_eq_sum #(
          .WIDTH(EST_W),
          .TERMS(2)
      ) u_acc (
          .i_terms({pilot_in[channel][pilot], kept}),
          .o_sum  (acc_sum)
      );

      always_ff @(posedge i_clk) begin
        acc_r[channel][pilot] <= acc_sum;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    acc_rb_first_r  <= tag_rb_first_r[READ_LATENCY-1];
    acc_rb_last_r   <= tag_rb_last_r[READ_LATENCY-1];
    acc_cand_last_r <= tag_cand_last_r[READ_LATENCY-1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_full_r  <= 1'b0;
      psum_done_r <= 1'b0;
    end else begin
      acc_full_r  <= returned && tag_symbol_last_r[READ_LATENCY-1];
      psum_done_r <= returned && tag_cand_last_r[READ_LATENCY-1];
    end
  end

  // cleared by every take, before the candidate's first read returns
  sop_clock_gate u_psum_gate (
      .i_clk    (i_clk),
      .i_en     (cand_take || returned),
      .i_test_en(1'b0),
      .o_clk    (psum_clk)
  );

  always_ff @(posedge psum_clk) begin
    if (cand_take) begin
      psum_r <= '0;
    end else begin
      psum_r <= psum_r + PSUM_W'(i_pilot_rd_data.power);
    end
  end

  // (1,2,1)/4 smoothing of the bundle's pilots, (3,1)/4 at its two ends
  // A smoothed pilot is the sum of the pair sums on either side of it, x(i-1) + x(i) + 1 and
  // x(i) + x(i+1) + 1, so each pair sum is formed once and the two ones give the rounding.
  // The pair across the RB boundary is kept for the first pilot of the next RB.
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_smooth
    logic signed [EST_W-1:0] outer_high;
    logic [PAIRS-1:0][PAIR_W:0] pair_sums;
    logic [PILOTS-1:0][SMOOTH_W-1:0] sums;
    logic [PILOTS:0][PAIR_W-1:0] pairs;

    assign outer_high = current_rb_last_r ? current_r[channel][2] : acc_r[channel][0];

    for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
      logic signed [EST_W-1:0] left;
      logic signed [EST_W-1:0] right;

      assign left = current_r[channel][pair];
      if (pair == PAIRS - 1) begin : g_outer
        assign right = outer_high;
      end else begin : g_inner
        assign right = current_r[channel][pair+1];
      end

      sop_cfe_eq_sum #(
          .WIDTH(PAIR_W + 1),
          .TERMS(2)
      ) u_pair (
          .i_terms({{PAIR_W'(right), 1'b1}, {PAIR_W'(left), 1'b1}}),
          .o_sum  (pair_sums[pair])
      );

      assign pairs[pair+1] = pair_sums[pair][PAIR_W:1];
    end

    assign pairs[0] = current_rb_first_r ? {current_r[channel][0], 1'b1} : previous_r[channel];

    for (genvar pilot = 0; pilot < PILOTS; pilot++) begin : g_pilot
      sop_cfe_eq_sum #(
          .WIDTH(SMOOTH_W),
          .TERMS(2)
      ) u_sum (
          .i_terms({SMOOTH_W'($signed(pairs[pilot+1])), SMOOTH_W'($signed(pairs[pilot]))}),
          .o_sum  (sums[pilot])
      );

      assign smoothed_channels[channel][pilot] = sums[pilot][EST_W+1:2];
    end

    assign boundary_pairs[channel] = pairs[PILOTS];

    // the low bits only carry into the result, and the pair sums fit their width
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PILOTS-1:0][1:0] unused_low;
    logic [PAIRS-1:0] unused_pair_low;
    /* verilator lint_on UNUSEDSIGNAL */
    for (genvar pilot = 0; pilot < PILOTS; pilot++) begin : g_unused_low
      assign unused_low[pilot] = sums[pilot][1:0];
    end
    for (genvar pair = 0; pair < PAIRS; pair++) begin : g_unused_pair
      assign unused_pair_low[pair] = pair_sums[pair][0];
    end
  end

  always_comb begin
    for (int pilot = 0; pilot < PILOTS; pilot++) begin
      smoothed.ant0[pilot].re = smoothed_channels[0][pilot];
      smoothed.ant0[pilot].im = smoothed_channels[1][pilot];
      smoothed.ant1[pilot].re = smoothed_channels[2][pilot];
      smoothed.ant1[pilot].im = smoothed_channels[3][pilot];
    end
  end

  // a bundle's last RB is written in the cycle after it arrives, any other RB when the next arrives
  assign est_wr_en   = current_valid_r && (current_rb_last_r || acc_full_r);
  assign est_wr_addr = {cand_half_r, slot_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_valid_r <= 1'b0;
      words_done_r    <= 1'b0;
      slot_r          <= '0;
    end else begin
      if (acc_full_r) begin
        current_valid_r <= 1'b1;
      end else if (est_wr_en) begin
        current_valid_r <= 1'b0;
      end
      if (cand_take) begin
        words_done_r <= 1'b0;
        slot_r       <= '0;
      end else if (est_wr_en) begin
        words_done_r <= current_cand_last_r;
        slot_r       <= slot_r + 1'b1;
      end
    end
  end

  sop_clock_gate u_current_gate (
      .i_clk    (i_clk),
      .i_en     (acc_full_r),
      .i_test_en(1'b0),
      .o_clk    (current_clk)
  );

  always_ff @(posedge current_clk) begin
    current_r           <= acc_r;
    current_rb_first_r  <= acc_rb_first_r;
    current_rb_last_r   <= acc_rb_last_r;
    current_cand_last_r <= acc_cand_last_r;
    previous_r          <= boundary_pairs;
  end

  // estimate memory, its output registered for READ_LATENCY
  sop_ram_1r1w #(
      .DEPTH(EST_DEPTH),
      .WIDTH($bits(est_word_t))
  ) u_est_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (est_wr_en),
      .i_wr_addr(est_wr_addr),
      .i_wr_data(smoothed),
      .i_wr_mask('1),
      .i_rd_en  (i_est_rd_en),
      .i_rd_addr(i_est_rd_addr),
      .o_rd_data(est_rd_word)
  );

  always_ff @(posedge i_clk) begin
    est_rd_data_r <= est_rd_word;
  end

  assign o_est_rd_data = est_rd_data_r;

  // G F normalized while the candidate is read, its leading one at bit GF_W - 1
  always_comb begin
    gf_log = '0;
    for (int position = 0; position < GF_W; position++) begin
      if (gf_r[position]) begin
        gf_log = GF_LOG_W'(position);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    gf_norm_r  <= gf_r << (GF_LOG_W'(GF_W - 1) - gf_log);
    gf_shift_r <= GF_LOG_W'(GF_W - 1) - gf_log;
    gf_zero_r  <= (gf_r == '0);
  end

  // leading one e of P, the six bits below it and RECIP
  assign power = (psum_r == '0) ? PSUM_W'(1) : psum_r;

  always_comb begin
    power_log = '0;
    for (int position = 0; position < PSUM_W; position++) begin
      if (power[position]) begin
        power_log = E_LOG_W'(position);
      end
    end
    power_norm  = power << (E_LOG_W'(PSUM_W - 1) - power_log);
    power_index = power_norm[PSUM_W-2-:RECIP_IDX_W];
  end

  // t = G F RECIP, four bits of RECIP a cycle from the lowest, the bits shifted out lie below M
  always_comb begin
    mult_terms[NIBBLE_W] = PARTIAL_W'(product_high_r);
    for (int bit_index = 0; bit_index < NIBBLE_W; bit_index++) begin
      mult_terms[bit_index] = recip_r[bit_index] ? PARTIAL_W'(gf_norm_r) << bit_index : '0;
    end
  end

  sop_cfe_eq_sum #(
      .WIDTH(PARTIAL_W),
      .TERMS(NIBBLE_W + 1)
  ) u_mult_sum (
      .i_terms(mult_terms),
      .o_sum  (mult_sum)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mult_left_r <= '0;
      gain_done_r <= 1'b0;
    end else begin
      if (psum_done_r) begin
        mult_left_r <= STEP_W'(MULT_STEPS);
      end else if (mult_left_r != '0) begin
        mult_left_r <= mult_left_r - 1'b1;
      end
      if (cand_take) begin
        gain_done_r <= 1'b0;
      end else if (mult_left_r == STEP_W'(1)) begin
        gain_done_r <= 1'b1;
      end
    end
  end

  sop_clock_gate u_mult_gate (
      .i_clk    (i_clk),
      .i_en     (psum_done_r || (mult_left_r != '0)),
      .i_test_en(1'b0),
      .o_clk    (mult_clk)
  );

  always_ff @(posedge mult_clk) begin
    if (psum_done_r) begin
      e_r            <= power_log;
      recip_r        <= RECIP[power_index];
      product_high_r <= '0;
    end else begin
      recip_r        <= recip_r >> NIBBLE_W;
      product_high_r <= GF_W'(mult_sum >> NIBBLE_W);
    end
  end

  // RECIP has bit 15 set, so the normalized product has its leading one at bit 36 (top set) or 35,
  // u = 35 + top - shift and S = 35 + e - log2 AL - u = e + shift - log2 AL - top
  assign product_top = product_high_r[GF_W-1];
  assign shift_raw = EXP_W'(e_r) + EXP_W'(gf_shift_r) - EXP_W'(cand_r.al_log) - EXP_W'(product_top);

  always_comb begin
    mant  = product_top ? product_high_r[GF_W-1-:MANT_W] : product_high_r[GF_W-2-:MANT_W];
    shift = SHIFT_W'(shift_raw);
    if (shift_raw < 0) begin
      shift = '0;
    end else if (int'(shift_raw) > SHIFT_MAX) begin
      shift = SHIFT_W'(SHIFT_MAX);
    end
  end

  // offer to the equalizer
  assign o_eq_valid     = busy_r && (failed_r || (words_done_r && gain_done_r));
  assign o_eq_cand      = cand_r;
  // a failed candidate and a zero t carry a zero gain
  assign o_eq_est.mant  = (failed_r || gf_zero_r) ? '0 : mant;
  assign o_eq_est.shift = (failed_r || gf_zero_r) ? '0 : shift;
  assign o_eq_est.half  = failed_r ? 1'b0 : cand_half_r;

`ifndef SYNTHESIS
  localparam int PAST_DEPTH_W = $clog2(READ_LATENCY + 1);

  logic [CAND_RB_MAX-1:0] written;
  int                     reads_issued;
  int                     reads_returned;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cand_take) begin
      written        <= '0;
      reads_issued   <= 0;
      reads_returned <= 0;
    end else begin
      if (est_wr_en) begin
        written[slot_r] <= 1'b1;
      end
      reads_issued   <= reads_issued + int'(read_issue);
      reads_returned <= reads_returned + int'(returned);
    end
  end

  // cycles since reset, so that $past never looks back across one
  logic [PAST_DEPTH_W-1:0] past_depth_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      past_depth_r <= '0;
    end else if (past_depth_r != PAST_DEPTH_W'(READ_LATENCY)) begin
      past_depth_r <= past_depth_r + 1'b1;
    end
  end

  a_cand_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cand_valid && !o_cand_ready |=> i_cand_valid && $stable(
      i_cand
  ) && $stable(
      i_cand_geom
  ));
  a_map_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_map_valid && !i_map_ready |=> o_map_valid && $stable(
      o_map_job
  ));
  a_bundle_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bundle_valid && !o_bundle_ready |=> i_bundle_valid && $stable(
      i_bundle
  ) && $stable(
      i_bundle_last
  ));
  a_eq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_eq_valid && !i_eq_ready |=> o_eq_valid && $stable(
      o_eq_cand
  ) && $stable(
      o_eq_est
  ));
  a_bundle_of_good :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bundle_valid |-> busy_r && !failed_r);
  a_write_current_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    est_wr_en |-> busy_r && !failed_r && est_wr_addr[EST_ADDR_W-1] == cand_half_r);
  a_write_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    est_wr_en |-> int'(slot_r) < CAND_RB_MAX && !written[slot_r]);
  a_write_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_eq_valid && !failed_r |-> $countones(
      written
  ) == (CCE_REGS << cand_r.al_log) / int'(geom_r.duration));
  a_reads_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    past_depth_r == PAST_DEPTH_W'(READ_LATENCY) |-> returned == $past(
      read_issue, READ_LATENCY
  ) && reads_returned <= reads_issued);
  a_reads_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_eq_valid && !failed_r |-> reads_issued == (CCE_REGS << cand_r.al_log) && reads_returned == reads_issued);
  a_rb_reads_adjacent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    returned && !tag_symbol_first_r[READ_LATENCY-1] |-> $past(
      returned
  ));
  a_reads_of_good :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_issue |-> busy_r && !failed_r);
`endif

endmodule
