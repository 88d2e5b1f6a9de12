module sop_crc
  import sop_pkg::*;
  import sop_tables_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_dec_start,
    input logic [   K_W-1:0] i_dec_k,
    input logic [RNTI_W-1:0] i_dec_rnti,

    input logic       i_leaf_valid,
    input llr_vec_t   i_leaf_llr,
    input leaf_type_t i_leaf_type,

    input logic              i_surv_valid,
    input slot_vec_t         i_surv_parent,
    input logic      [L-1:0] i_surv_bit,

    input logic [L-1:0] i_live,
    input metric_vec_t  i_metric,
    input slot_vec_t    i_order,

    input logic i_tree_done,

    output logic         o_kill_valid,
    output logic [L-1:0] o_kill,
    output logic         o_early_stop,

    output logic                          o_outcome_valid,
    output result_status_e                o_outcome_status,
    output logic           [  SLOT_W-1:0] o_outcome_slot,
    output logic           [METRIC_W-1:0] o_outcome_metric
);

  localparam int PARITY_W = $clog2(CRC_LEN);
  localparam int KEY_W = 1 + METRIC_W + SLOT_W;
  localparam int PAIRS = L / 2;
  localparam int FINALISTS = L / 4;

  // column d is looked up at d rounded down to a multiple of COLUMN_STRIDE and
  // stepped on by the remainder
  localparam int COLUMN_STRIDE = 8;
  localparam int FINE_W = $clog2(COLUMN_STRIDE);
  localparam int COARSE_ENTRIES = (K_MAX - 1) / COLUMN_STRIDE + 1;
  localparam int COARSE_W = KC_W - FINE_W;

  typedef logic [CRC_LEN-1:0] coarse_rom_t[COARSE_ENTRIES];

  function automatic coarse_rom_t coarse_columns();
    coarse_rom_t rom;
    for (int c = 0; c < COARSE_ENTRIES; c++) begin
      rom[c] = CRC_COLUMN[c*COLUMN_STRIDE];
    end
    return rom;
  endfunction

  localparam coarse_rom_t COARSE_ROM = coarse_columns();

  // initial syndrome stepping
  localparam int STEP_BITS = 8;
  localparam int STEP_LOG = $clog2(STEP_BITS);
  localparam int STEPS_W = K_W - STEP_LOG;
  localparam logic [CRC_LEN-1:0] CRC_POLY = CRC_COLUMN[0];
  localparam logic [CRC_LEN-1:0] ONES_ROM[STEP_BITS] = CRC_ONES[0:STEP_BITS-1];

  // one more zero after the message, as a multiply by x modulo the generator
  function automatic logic [CRC_LEN-1:0] crc_step(logic [CRC_LEN-1:0] value, int count);
    logic [CRC_LEN-1:0] result;
    result = value;
    for (int z = 0; z < count; z++) begin
      result = (result >> 1) ^ (result[0] ? CRC_POLY : '0);
    end
    return result;
  endfunction

  // a key orders slots by (no pass, metric, order), smallest wins
  localparam int KEY_FAIL = KEY_W - 1;
  localparam int KEY_METRIC_LSB = SLOT_W;

  logic running_r;
  logic running_nxt;

  logic leaf_payload;
  logic leaf_crc;
  logic surv_update;
  logic tree_end;

  logic [KC_W-1:0] distance;
  logic [COARSE_W-1:0] distance_coarse;
  logic [FINE_W-1:0] distance_fine;
  logic [CRC_LEN-1:0] column_stepped;
  logic [CRC_LEN-1:0] column_r;
  logic [CRC_LEN-1:0] column_nxt;

  logic [CRC_LEN-1:0] rnti_mask;
  logic [CRC_LEN-1:0] ones_r;
  logic [CRC_LEN-1:0] ones_nxt;
  logic [CRC_LEN-1:0] ones_stepped;
  logic [STEPS_W-1:0] steps_r;
  logic [STEPS_W-1:0] steps_nxt;
  logic init_busy_r;
  logic init_busy_nxt;
  logic [L-1:0][L-1:0] source_hot;
  logic [L-1:0] flip;
  logic [CRC_LEN-1:0] flip_value;
  logic [CRC_LEN-1:0] parity_hot;
  logic [PARITY_W-1:0] parity_index;
  logic [L-1:0] hard;
  logic [L-1:0][CRC_LEN-1:0] syndrome_r;
  logic [L-1:0][CRC_LEN-1:0] syndrome_nxt;

  logic kill_valid_r;
  logic [L-1:0] kill_r;
  logic early_stop_r;
  logic [L-1:0] kill_nxt;
  logic early_stop_nxt;

  logic pass_valid_r;
  logic [L-1:0] pass_r;
  logic [L-1:0] pass_nxt;

  logic [L-1:0][KEY_W-1:0] key;
  logic [PAIRS-1:0][KEY_W-1:0] pair_key;
  logic [PAIRS-1:0][SLOT_W-1:0] pair_slot;
  logic [FINALISTS-1:0][KEY_W-1:0] finalist_key;
  logic [FINALISTS-1:0][SLOT_W-1:0] finalist_slot;

  logic [KEY_W-1:0] winner_key;
  logic [SLOT_W-1:0] winner_slot;

  logic outcome_valid_r;
  result_status_e outcome_status_r;
  logic [SLOT_W-1:0] outcome_slot_r;
  logic [METRIC_W-1:0] outcome_metric_r;
  logic outcome_valid_nxt;
  result_status_e outcome_status_nxt;
  logic [SLOT_W-1:0] outcome_slot_nxt;
  logic [METRIC_W-1:0] outcome_metric_nxt;

  // event decode
  assign leaf_payload = running_r && i_leaf_valid && i_leaf_type.kind == LEAF_PAYLOAD;
  assign leaf_crc = running_r && i_leaf_valid && i_leaf_type.kind == LEAF_CRC;
  assign surv_update = running_r && i_surv_valid;
  assign tree_end = running_r && i_tree_done;

  always_comb begin
    running_nxt = running_r;
    if (i_dec_start) begin
      running_nxt = 1'b1;
    end else if (early_stop_nxt || tree_end) begin
      running_nxt = 1'b0;
    end
  end

  // column of the payload bit
  // K - 1 - j is formed as K + ~j, which needs one adder instead of two.
  assign distance = KC_W'(i_dec_k) + ~i_leaf_type.index;

  assign distance_coarse = distance[KC_W-1:FINE_W];
  assign distance_fine = distance[FINE_W-1:0];

  always_comb begin
    column_stepped = COARSE_ROM[distance_coarse];
    for (int b = FINE_W - 1; b >= 0; b--) begin
      if (distance_fine[b]) begin
        column_stepped = crc_step(column_stepped, 1 << b);
      end
    end
  end

  always_comb begin
    column_nxt = column_r;
    if (leaf_payload) begin
      column_nxt = column_stepped;
    end
  end

  // rnti on parity bits 8 to 23
  always_comb begin
    rnti_mask = '0;
    for (int b = 0; b < RNTI_W; b++) begin
      rnti_mask[CRC_LEN-1-b] = i_dec_rnti[b];
    end
  end

  // initial syndrome
  // Only CRC_ONES[K mod 8] is stored, and the other zeros are shifted in eight a
  // cycle while every syndrome is rewritten. This needs the first leaf no earlier
  // than K / 8 + 1 cycles after the start, which the tree walk gives at every N
  // (N = 32 carries at most 8 payload bits and reaches its first leaf in 6).
  assign ones_stepped = crc_step(ones_r, STEP_BITS);

  always_comb begin
    ones_nxt = ones_r;
    steps_nxt = steps_r;
    init_busy_nxt = init_busy_r;
    if (i_dec_start) begin
      ones_nxt = ONES_ROM[i_dec_k[STEP_LOG-1:0]];
      steps_nxt = i_dec_k[K_W-1:STEP_LOG];
      init_busy_nxt = i_dec_k[K_W-1:STEP_LOG] != '0;
    end else if (init_busy_r) begin
      ones_nxt = ones_stepped;
      steps_nxt = steps_r - 1'b1;
      init_busy_nxt = steps_r != STEPS_W'(1);
    end
  end

  // syndromes
  assign parity_index = i_leaf_type.index[PARITY_W-1:0];

  always_comb begin
    for (int l = 0; l < L; l++) begin
      hard[l] = i_leaf_llr[l][LLR_W-1];
    end
  end

  // syndrome update
  // Every update is an and-or copy from a one-hot source slot and an xor. A
  // survivor takes its parent and the column, a crc leaf keeps the own slot and
  // flips the parity bit, and an init step takes no source and the initial value.
  // Sharing one and-or for all three saves a 192-bit mux.
  always_comb begin
    for (int m = 0; m < CRC_LEN; m++) begin
      parity_hot[m] = parity_index == PARITY_W'(m);
    end
  end

  always_comb begin
    for (int s = 0; s < L; s++) begin
      for (int l = 0; l < L; l++) begin
        if (i_dec_start || init_busy_r) begin
          source_hot[s][l] = 1'b0;
        end else if (surv_update) begin
          source_hot[s][l] = i_surv_parent[s] == SLOT_W'(l);
        end else begin
          source_hot[s][l] = s == l;
        end
      end
    end

    if (i_dec_start || init_busy_r) begin
      flip = '1;
      flip_value = ones_nxt ^ rnti_mask;
    end else if (surv_update) begin
      flip = i_surv_bit;
      flip_value = column_r;
    end else begin
      flip = leaf_crc ? hard : '0;
      flip_value = parity_hot;
    end
  end

  always_comb begin
    for (int s = 0; s < L; s++) begin
      syndrome_nxt[s] = '0;
      for (int l = 0; l < L; l++) begin
        syndrome_nxt[s] = syndrome_nxt[s] | (source_hot[s][l] ? syndrome_r[l] : '0);
      end
      syndrome_nxt[s] = syndrome_nxt[s] ^ (flip[s] ? flip_value : '0);
    end
  end

  // crc leaf pruning
  always_comb begin
    for (int l = 0; l < L; l++) begin
      kill_nxt[l] = leaf_crc && i_live[l] && (hard[l] != ((syndrome_r[l] & parity_hot) != '0));
    end
    early_stop_nxt = leaf_crc && ((i_live & ~kill_nxt) == '0);
  end

  // final check
  always_comb begin
    for (int l = 0; l < L; l++) begin
      pass_nxt[l] = i_live[l] && (syndrome_r[l] == '0);
    end
  end

  // winner
  always_comb begin
    for (int l = 0; l < L; l++) begin
      key[l] = {!pass_r[l], i_metric[l], i_order[l]};
    end

    for (int p = 0; p < PAIRS; p++) begin
      if (key[2*p+1] < key[2*p]) begin
        pair_key[p]  = key[2*p+1];
        pair_slot[p] = SLOT_W'(2 * p + 1);
      end else begin
        pair_key[p]  = key[2*p];
        pair_slot[p] = SLOT_W'(2 * p);
      end
    end

    for (int f = 0; f < FINALISTS; f++) begin
      if (pair_key[2*f+1] < pair_key[2*f]) begin
        finalist_key[f]  = pair_key[2*f+1];
        finalist_slot[f] = pair_slot[2*f+1];
      end else begin
        finalist_key[f]  = pair_key[2*f];
        finalist_slot[f] = pair_slot[2*f];
      end
    end

    if (finalist_key[1] < finalist_key[0]) begin
      winner_key  = finalist_key[1];
      winner_slot = finalist_slot[1];
    end else begin
      winner_key  = finalist_key[0];
      winner_slot = finalist_slot[0];
    end
  end

  // outcome
  always_comb begin
    outcome_valid_nxt  = 1'b0;
    outcome_status_nxt = outcome_status_r;
    outcome_slot_nxt   = outcome_slot_r;
    outcome_metric_nxt = outcome_metric_r;
    if (early_stop_nxt) begin
      outcome_valid_nxt  = 1'b1;
      outcome_status_nxt = ST_EARLY_STOP;
      outcome_slot_nxt   = '0;
      outcome_metric_nxt = '0;
    end else if (pass_valid_r) begin
      outcome_valid_nxt = 1'b1;
      if (winner_key[KEY_FAIL]) begin
        outcome_status_nxt = ST_FAIL;
        outcome_slot_nxt   = '0;
        outcome_metric_nxt = '0;
      end else begin
        outcome_status_nxt = ST_PASS;
        outcome_slot_nxt   = winner_slot;
        outcome_metric_nxt = winner_key[KEY_METRIC_LSB+:METRIC_W];
      end
    end
  end

  // control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r        <= 1'b0;
      init_busy_r      <= 1'b0;
      steps_r          <= '0;
      kill_valid_r     <= 1'b0;
      kill_r           <= '0;
      early_stop_r     <= 1'b0;
      pass_valid_r     <= 1'b0;
      outcome_valid_r  <= 1'b0;
      outcome_status_r <= ST_FAIL;
      outcome_slot_r   <= '0;
      outcome_metric_r <= '0;
    end else begin
      running_r        <= running_nxt;
      init_busy_r      <= init_busy_nxt;
      steps_r          <= steps_nxt;
      kill_valid_r     <= leaf_crc;
      kill_r           <= kill_nxt;
      early_stop_r     <= early_stop_nxt;
      pass_valid_r     <= tree_end;
      outcome_valid_r  <= outcome_valid_nxt;
      outcome_status_r <= outcome_status_nxt;
      outcome_slot_r   <= outcome_slot_nxt;
      outcome_metric_r <= outcome_metric_nxt;
    end
  end

  // datapath registers
  always_ff @(posedge i_clk) begin
    syndrome_r <= syndrome_nxt;
    ones_r     <= ones_nxt;
    column_r   <= column_nxt;
    pass_r     <= pass_nxt;
  end

  assign o_kill_valid     = kill_valid_r;
  assign o_kill           = kill_r;
  assign o_early_stop     = early_stop_r;
  assign o_outcome_valid  = outcome_valid_r;
  assign o_outcome_status = outcome_status_r;
  assign o_outcome_slot   = outcome_slot_r;
  assign o_outcome_metric = outcome_metric_r;

`ifndef SYNTHESIS
  logic outcome_pending_r;
  logic [L-1:0] live_before_r;

  always_ff @(posedge i_clk) begin
    live_before_r <= i_live;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outcome_pending_r <= 1'b0;
    end else if (i_dec_start) begin
      outcome_pending_r <= 1'b1;
    end else if (o_outcome_valid) begin
      outcome_pending_r <= 1'b0;
    end
  end

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_outcome_valid |-> outcome_pending_r);
  a_start_after_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_start |-> !outcome_pending_r);
  a_kill_at_crc_leaf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_leaf_valid && i_leaf_type.kind == LEAF_CRC) |=> !o_kill_valid);
  a_kill_live_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_kill & ~live_before_r) == '0);
  a_no_kill_between_leaves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_kill_valid |-> o_kill == '0);
  a_early_stop_all_dead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_early_stop |-> o_kill_valid && (live_before_r & ~o_kill) == '0);
  a_early_stop_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_early_stop |-> o_outcome_valid && o_outcome_status == ST_EARLY_STOP);
  a_winner_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_outcome_valid && o_outcome_status == ST_PASS |-> i_live[o_outcome_slot]);
  a_crc_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      leaf_crc |-> int'(i_leaf_type.index) < CRC_LEN);
  a_coarse_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      leaf_payload |-> int'(distance_coarse) < COARSE_ENTRIES);
  a_payload_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      leaf_payload |-> i_leaf_type.index < KC_W'(i_dec_k));
  a_k_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_start |-> i_dec_k >= K_W'(K_MIN) && i_dec_k <= K_W'(K_MAX));
  a_surv_apart_from_crc_leaf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(surv_update && leaf_crc));
  a_no_leaf_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      init_busy_r |-> !leaf_crc && !surv_update && !tree_end);
  a_rnti_stable_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_busy_r |-> $stable(i_dec_rnti));
  a_metric_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_valid_r |-> $stable(i_metric));
  a_order_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_valid_r |-> $stable(i_order));
  a_live_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_valid_r |-> $stable(i_live));
`endif

endmodule
