module sop_scu_psum
  import sop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                                         i_valid,
    input logic [    N_LOG_W-1:0]                       i_level,
    input logic [CHAN_ADDR_W-1:0]                       i_word,
    input logic [          L-1:0][N_LOG_MAX-2:0][L-1:0] i_row_sel,
    input logic [          L-1:0]                       i_u_last,

    input logic                   i_rd_en,
    input logic [    N_LOG_W-1:0] i_rd_level,
    input logic [CHAN_ADDR_W-2:0] i_rd_word,

    output logic [L-1:0][LANES-1:0] o_beta
);

  localparam int LANE_BITS = 3;
  localparam int STORED_LEVELS = N_LOG_MAX - 1;
  localparam int FIRST_BYTE_LEVEL = LANE_BITS;
  localparam int FIRST_RAM_LEVEL = 4;
  localparam int BYTES = (1 << (FIRST_RAM_LEVEL - FIRST_BYTE_LEVEL)) - 1;
  localparam int RAM_LEVELS = STORED_LEVELS - FIRST_RAM_LEVEL;

  logic beta0_r[L];
  logic [1:0] beta1_r[L];
  logic [3:0] beta2_r[L];
  logic [L-1:0][LANES-1:0] beta_byte[BYTES];
  logic [LANES-1:0] row_byte[L][STORED_LEVELS];
  logic [LANES-1:0] slot_byte[L][STORED_LEVELS];
  logic slot_beta0[L];
  logic [1:0] slot_beta1[L];
  logic [3:0] slot_beta2[L];
  logic [STORED_LEVELS-1:0] level_below;
  logic [BYTES-1:0] byte_hit;
  logic [BYTES-1:0] byte_take;
  logic [L-1:0][LANES-1:0] ram_data[RAM_LEVELS];
  logic [FIRST_BYTE_LEVEL-1:0] small_en;
  logic [FIRST_BYTE_LEVEL-1:0] small_clk;

  // a flop level j from 3 up keeps 2^(j-3) bytes, starting at byte 2^(j-3) - 1
  function automatic int byte_base(int level);
    return (1 << (level - FIRST_BYTE_LEVEL)) - 1;
  endfunction

  function automatic int byte_level(int index);
    int level;
    level = FIRST_BYTE_LEVEL;
    for (int j = FIRST_BYTE_LEVEL; j < FIRST_RAM_LEVEL; j++) begin
      if (index >= byte_base(j)) begin
        level = j;
      end
    end
    return level;
  endfunction

  always_comb begin
    for (int j = 0; j < STORED_LEVELS; j++) begin
      level_below[j] = (N_LOG_W'(j) < i_level);
    end
  end

  // word select inside every row, then the one-hot row crossbar per slot
  // a level that does not take part reads as zero, so the xor trees need no masks
  always_comb begin
    for (int r = 0; r < L; r++) begin
      for (int j = 0; j < STORED_LEVELS; j++) begin
        row_byte[r][j] = '0;
      end
      for (int b = 0; b < BYTES; b++) begin
        row_byte[r][byte_level(b)] = row_byte[r][byte_level(b)] |
            (beta_byte[b][r] & {LANES{byte_take[b]}});
      end
      for (int j = FIRST_RAM_LEVEL; j < STORED_LEVELS; j++) begin
        if (level_below[j] && !i_word[j-FIRST_BYTE_LEVEL]) begin
          row_byte[r][j] = ram_data[j-FIRST_RAM_LEVEL][r];
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < L; l++) begin
      slot_beta0[l] = 1'b0;
      slot_beta1[l] = '0;
      slot_beta2[l] = '0;
      for (int j = 0; j < STORED_LEVELS; j++) begin
        slot_byte[l][j] = '0;
      end
      for (int r = 0; r < L; r++) begin
        slot_beta0[l] = slot_beta0[l] | (beta0_r[r] & i_row_sel[l][0][r]);
        slot_beta1[l] = slot_beta1[l] | (beta1_r[r] & {2{i_row_sel[l][1][r]}});
        slot_beta2[l] = slot_beta2[l] | (beta2_r[r] & {4{i_row_sel[l][2][r]}});
        for (int j = FIRST_BYTE_LEVEL; j < STORED_LEVELS; j++) begin
          slot_byte[l][j] = slot_byte[l][j] | (row_byte[r][j] & {LANES{i_row_sel[l][j][r]}});
        end
      end
    end
  end

  // bit x = 8c + k takes every stored left level j below the current one with bit j of x clear
  always_comb begin
    for (int l = 0; l < L; l++) begin
      for (int k = 0; k < LANES; k++) begin
        o_beta[l][k] = i_u_last[l];
        if (!k[0]) begin
          o_beta[l][k] = o_beta[l][k] ^ (slot_beta0[l] & level_below[0]);
        end
        if (!k[1]) begin
          o_beta[l][k] = o_beta[l][k] ^ (slot_beta1[l][k%2] & level_below[1]);
        end
        if (!k[2]) begin
          o_beta[l][k] = o_beta[l][k] ^ (slot_beta2[l][k%4] & level_below[2]);
        end
        for (int j = FIRST_BYTE_LEVEL; j < STORED_LEVELS; j++) begin
          o_beta[l][k] = o_beta[l][k] ^ slot_byte[l][j][k];
        end
      end
    end
  end

  // every row is written in the same cycle, and one gate per level or byte serves all rows
  assign small_en[0] = i_valid && i_level == N_LOG_W'(0);
  assign small_en[1] = i_valid && i_level == N_LOG_W'(1);
  assign small_en[2] = i_valid && i_level == N_LOG_W'(2);

  for (genvar j = 0; j < FIRST_BYTE_LEVEL; j++) begin : g_small_gate
    sop_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (small_en[j]),
        .i_test_en(1'b0),
        .o_clk    (small_clk[j])
    );
  end

  always_ff @(posedge small_clk[0]) begin
    for (int r = 0; r < L; r++) begin
      beta0_r[r] <= o_beta[r][0];
    end
  end

  always_ff @(posedge small_clk[1]) begin
    for (int r = 0; r < L; r++) begin
      beta1_r[r] <= o_beta[r][1:0];
    end
  end

  always_ff @(posedge small_clk[2]) begin
    for (int r = 0; r < L; r++) begin
      beta2_r[r] <= o_beta[r][3:0];
    end
  end

  for (genvar b = 0; b < BYTES; b++) begin : g_byte
    localparam int LEVEL = byte_level(b);
    localparam int OFFSET = b - byte_base(LEVEL);
    localparam int WORD_MASK = (1 << (LEVEL - FIRST_BYTE_LEVEL)) - 1;

    logic byte_en;
    logic byte_clk;
    logic [L-1:0][LANES-1:0] byte_r;

    assign byte_hit[b] = (i_word & CHAN_ADDR_W'(WORD_MASK)) == CHAN_ADDR_W'(OFFSET);
    assign byte_take[b] = byte_hit[b] && level_below[LEVEL] && !i_word[LEVEL-FIRST_BYTE_LEVEL];

    // every slot stores its own new left level in its own row
    assign byte_en = i_valid && i_level == N_LOG_W'(LEVEL) && byte_hit[b];

    sop_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (byte_en),
        .i_test_en(1'b0),
        .o_clk    (byte_clk)
    );

    always_ff @(posedge byte_clk) begin
      byte_r <= o_beta;
    end

    assign beta_byte[b] = byte_r;
  end

  // Levels 4 to 7 are kept in macros, one per level, with byte c of every row in word c. They are
  // read a cycle ahead for the operation at issue. A level is never read while written, because a
  // g operation writes only its own destination level and is followed by an f operation.
  for (genvar v = 0; v < RAM_LEVELS; v++) begin : g_ram
    localparam int LEVEL = FIRST_RAM_LEVEL + v;
    localparam int DEPTH = 1 << (LEVEL - FIRST_BYTE_LEVEL);
    localparam int ADDR_W = LEVEL - FIRST_BYTE_LEVEL;

    sop_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_wr_en  (i_valid && i_level == N_LOG_W'(LEVEL)),
        .i_wr_addr(i_word[ADDR_W-1:0]),
        .i_wr_data(o_beta),
        .i_wr_mask('1),
        .i_rd_en  (i_rd_en && i_rd_level > N_LOG_W'(LEVEL)),
        .i_rd_addr(i_rd_word[ADDR_W-1:0]),
        .o_rd_data(ram_data[v])
    );
  end

`ifndef SYNTHESIS
  a_word_in_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_level >= N_LOG_W'(FIRST_BYTE_LEVEL)
      |-> int'(i_word) < (1 << (int'(i_level) - FIRST_BYTE_LEVEL)));
  a_ram_read_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $past(i_rd_en));
  a_ram_level_not_read_while_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_level >= N_LOG_W'(FIRST_RAM_LEVEL) && i_rd_en |-> i_rd_level <= i_level);
`endif

endmodule
