module sop_scu_llrmem
  import sop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_rd_en,
    input logic [BANK_ADDR_W-1:0] i_rd_addr,

    input  logic                           i_src_chan,
    input  logic [N_LOG_W-1:0]             i_src_level,
    input  logic [ WORD_W-1:0]             i_chan_lo,
    input  logic [ WORD_W-1:0]             i_chan_hi,
    input  logic [      L-1:0][     L-1:0] i_row_sel,
    output logic [      L-1:0][WORD_W-1:0] o_src_lo,
    output logic [      L-1:0][WORD_W-1:0] o_src_hi,

    input logic                               i_wr_en,
    input logic [    N_LOG_W-1:0]             i_wr_level,
    input logic                               i_wr_hi,
    input logic [BANK_ADDR_W-1:0]             i_wr_addr,
    input logic [          L-1:0][WORD_W-1:0] i_wr_data
);

  localparam int BANK_WORDS = 32;
  localparam int LEVEL1_LLRS = 2;
  localparam int LEVEL2_LLRS = 4;
  localparam int LEVEL3_LLRS = 8;
  localparam int FIRST_BANK_LEVEL = 4;

  typedef logic [LANES-1:0][LLR_W-1:0] word_t;

  word_t bank_lo_data[L];
  word_t bank_hi_data[L];
  logic [LEVEL1_LLRS-1:0][LLR_W-1:0] level1_r[L];
  logic [LEVEL2_LLRS-1:0][LLR_W-1:0] level2_r[L];
  logic [LEVEL3_LLRS-1:0][LLR_W-1:0] level3_r[L];
  word_t row_lo[L];
  word_t row_hi[L];
  logic bank_wr;
  logic [FIRST_BANK_LEVEL-1:1] level_clk;
  word_t xbar_lo[L];
  word_t xbar_hi[L];
  word_t chan_lo;
  word_t chan_hi;

  // ripple increment, because the flow maps a negation to a prefix tree
  function automatic logic [LLR_W-1:0] to_sign_magnitude(logic [LLR_W-1:0] value);
    logic [LLR_W-2:0] flipped;
    logic [LLR_W-2:0] magnitude;
    logic carry;
    flipped = value[LLR_W-2:0] ^ {(LLR_W - 1) {value[LLR_W-1]}};
    carry   = value[LLR_W-1];
    for (int i = 0; i < LLR_W - 1; i++) begin
      magnitude[i] = flipped[i] ^ carry;
      carry = flipped[i] & carry;
    end
    return {value[LLR_W-1], magnitude};
  endfunction

  assign bank_wr = i_wr_en && (i_wr_level >= N_LOG_W'(FIRST_BANK_LEVEL));

  // per-slot banks, lower and upper half of every level
  for (genvar r = 0; r < L; r++) begin : g_bank
    sop_ram_1r1w #(
        .DEPTH(BANK_WORDS),
        .WIDTH(WORD_W)
    ) u_lo (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_wr_en  (bank_wr && !i_wr_hi),
        .i_wr_addr(i_wr_addr),
        .i_wr_data(i_wr_data[r]),
        .i_wr_mask('1),
        .i_rd_en  (i_rd_en),
        .i_rd_addr(i_rd_addr),
        .o_rd_data(bank_lo_data[r])
    );

    sop_ram_1r1w #(
        .DEPTH(BANK_WORDS),
        .WIDTH(WORD_W)
    ) u_hi (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_wr_en  (bank_wr && i_wr_hi),
        .i_wr_addr(i_wr_addr),
        .i_wr_data(i_wr_data[r]),
        .i_wr_mask('1),
        .i_rd_en  (i_rd_en),
        .i_rd_addr(i_rd_addr),
        .o_rd_data(bank_hi_data[r])
    );
  end

  // flop levels 1 to 3, one clock gate per level across the rows
  for (genvar v = 1; v < FIRST_BANK_LEVEL; v++) begin : g_level_gate
    sop_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (i_wr_en && i_wr_level == N_LOG_W'(v)),
        .i_test_en(1'b0),
        .o_clk    (level_clk[v])
    );
  end

  always_ff @(posedge level_clk[1]) begin
    for (int r = 0; r < L; r++) begin
      level1_r[r] <= i_wr_data[r][LEVEL1_LLRS*LLR_W-1:0];
    end
  end

  always_ff @(posedge level_clk[2]) begin
    for (int r = 0; r < L; r++) begin
      level2_r[r] <= i_wr_data[r][LEVEL2_LLRS*LLR_W-1:0];
    end
  end

  always_ff @(posedge level_clk[3]) begin
    for (int r = 0; r < L; r++) begin
      level3_r[r] <= i_wr_data[r][LEVEL3_LLRS*LLR_W-1:0];
    end
  end

  // row sources, input pairs (i, i + half) in matching lanes
  // the channel words enter through row 0, which every slot selects, to save a source mux per slot
  // lanes above the width of a flop level carry bank data, which the writes of that level drop
  always_comb begin
    for (int r = 0; r < L; r++) begin
      row_lo[r] = bank_lo_data[r];
      row_hi[r] = bank_hi_data[r];
      if (r == 0 && i_src_chan) begin
        row_lo[r] = chan_lo;
        row_hi[r] = chan_hi;
      end
      case (i_src_level)
        N_LOG_W'(1): begin
          row_lo[r][0] = level1_r[r][0];
          row_hi[r][0] = level1_r[r][1];
        end
        N_LOG_W'(2): begin
          row_lo[r][1:0] = level2_r[r][1:0];
          row_hi[r][1:0] = level2_r[r][3:2];
        end
        N_LOG_W'(3): begin
          row_lo[r][3:0] = level3_r[r][3:0];
          row_hi[r][3:0] = level3_r[r][7:4];
        end
        default: ;
      endcase
    end
  end

  // one-hot and-or crossbar, with the selects decoded outside so that synthesis keeps the and-or form
  always_comb begin
    for (int l = 0; l < L; l++) begin
      xbar_lo[l] = '0;
      xbar_hi[l] = '0;
      for (int r = 0; r < L; r++) begin
        xbar_lo[l] = xbar_lo[l] | (row_lo[r] & {WORD_W{i_row_sel[l][r]}});
        xbar_hi[l] = xbar_hi[l] | (row_hi[r] & {WORD_W{i_row_sel[l][r]}});
      end
    end
  end

  // channel llrs are two's complement and every internal level is sign-magnitude
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      chan_lo[k] = to_sign_magnitude(i_chan_lo[k*LLR_W+:LLR_W]);
      chan_hi[k] = to_sign_magnitude(i_chan_hi[k*LLR_W+:LLR_W]);
    end
  end

  always_comb begin
    for (int l = 0; l < L; l++) begin
      o_src_lo[l] = xbar_lo[l];
      o_src_hi[l] = xbar_hi[l];
    end
  end

`ifndef SYNTHESIS
  for (genvar l = 0; l < L; l++) begin : g_sel_check
    a_row_sel_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> $onehot(i_row_sel[l]));
  end

  a_wr_level_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> i_wr_level <= N_LOG_W'(N_LOG_MAX - 1));
`endif

endmodule
