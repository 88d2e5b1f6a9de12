module sop_scu_llrmem
  import sop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_rd_en,
    input logic [BANK_ADDR_W-1:0] i_rd_addr,

    input  logic                          i_src_chan,
    input  logic [WORD_W-1:0]             i_chan_lo,
    input  logic [WORD_W-1:0]             i_chan_hi,
    input  logic [     L-1:0][     L-1:0] i_row_sel,
    output logic [     L-1:0][WORD_W-1:0] o_src_lo,
    output logic [     L-1:0][WORD_W-1:0] o_src_hi,

    input logic                               i_wr_en,
    input logic [    N_LOG_W-1:0]             i_wr_level,
    input logic                               i_wr_hi,
    input logic [BANK_ADDR_W-1:0]             i_wr_addr,
    input logic [          L-1:0][WORD_W-1:0] i_wr_data
);

  localparam int BANK_WORDS = 64;
  localparam int FIRST_BANK_LEVEL = 4;

  typedef logic [LANES-1:0][LLR_W-1:0] word_t;

  word_t bank_lo_data[L];
  word_t bank_hi_data[L];
  word_t upper_data[L];
  word_t row_lo[L];
  word_t row_hi[L];
  logic stored;
  logic small_level;
  logic lo_wr;
  logic hi_wr;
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

  // a level below 4 fits one word and writes both halves in one cycle
  assign stored = i_wr_en && (i_wr_level != '0);
  assign small_level = (i_wr_level < N_LOG_W'(FIRST_BANK_LEVEL));
  assign lo_wr = stored && (small_level || !i_wr_hi);
  assign hi_wr = stored && (small_level || i_wr_hi);

  // upper half of a small level moves down to lane 0, lanes above it are unused
  always_comb begin
    for (int r = 0; r < L; r++) begin
      upper_data[r] = i_wr_data[r];
      unique case (i_wr_level)
        N_LOG_W'(1): upper_data[r][0] = i_wr_data[r][LLR_W+:LLR_W];
        N_LOG_W'(2): upper_data[r][1:0] = i_wr_data[r][2*LLR_W+:2*LLR_W];
        N_LOG_W'(3): upper_data[r][3:0] = i_wr_data[r][4*LLR_W+:4*LLR_W];
        default: ;
      endcase
    end
  end

  // per-row banks, lower and upper half of every level
  for (genvar r = 0; r < L; r++) begin : g_bank
    sop_ram_1r1w #(
        .DEPTH(BANK_WORDS),
        .WIDTH(WORD_W)
    ) u_lo (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_wr_en  (lo_wr),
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
        .i_wr_en  (hi_wr),
        .i_wr_addr(i_wr_addr),
        .i_wr_data(upper_data[r]),
        .i_wr_mask('1),
        .i_rd_en  (i_rd_en),
        .i_rd_addr(i_rd_addr),
        .o_rd_data(bank_hi_data[r])
    );
  end

  // the channel words enter through row 0, which every slot selects, to save a source mux per slot
  always_comb begin
    for (int r = 0; r < L; r++) begin
      row_lo[r] = bank_lo_data[r];
      row_hi[r] = bank_hi_data[r];
      if (r == 0 && i_src_chan) begin
        row_lo[r] = chan_lo;
        row_hi[r] = chan_hi;
      end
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
