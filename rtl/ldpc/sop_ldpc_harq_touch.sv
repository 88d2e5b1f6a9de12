module sop_ldpc_harq_touch
  import sop_ldpc_pkg::*;
#(
    parameter int ADDR_W = 13
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                     i_clear,
    input logic [       ADDR_W-1:0] i_base,
    input logic [REGION_WORD_W-1:0] i_words,
    input logic                     i_fill,

    // first-touch check of an accepted request
    input  logic                     i_check,
    input  logic [REGION_WORD_W-1:0] i_check_word,
    output logic                     o_first,

    // zero fill, one candidate word per bank
    output logic [1:0]             o_zero_valid,
    output logic [1:0][ADDR_W-1:0] o_zero_addr,
    input  logic [1:0]             i_zero_grant,
    output logic                   o_done
);

  localparam int SLICE_W = 32;
  localparam int SLICES = (REGION_WORDS_MAX + SLICE_W - 1) / SLICE_W;
  localparam int SLICE_INDEX_W = $clog2(SLICES);
  localparam int HALF = SLICE_W / 2;

  logic [       SLICES-1:0][SLICE_W-1:0] touched_r;

  // scan over the region a slice of 32 words at a time
  logic [SLICE_INDEX_W-1:0]              scan_r;
  logic [  REGION_WORD_W:0]              scan_left_r;
  logic [       ADDR_W-1:0]              scan_addr_r;
  logic                                  scan_done_r;
  logic                                  base_bank_r;

  logic [      SLICE_W-1:0]              in_region;
  logic [      SLICE_W-1:0]              covered;
  logic [              1:0]              found;
  logic [              1:0][        3:0] pick;
  logic [              1:0][        4:0] lane;
  logic [              1:0]              candidate;
  logic [              1:0]              written;
  logic                                  slice_last;

  logic [SLICE_INDEX_W-1:0]              check_slice;
  logic [              4:0]              check_lane;

  assign check_slice = i_check_word[REGION_WORD_W-1:5];
  assign check_lane = i_check_word[4:0];
  assign o_first = int'(check_slice) < SLICES ? !touched_r[check_slice][check_lane] : 1'b0;

  // words at or above the region size count as touched
  always_comb begin
    for (int index = 0; index < SLICE_W; index++) begin
      in_region[index] = scan_left_r > (REGION_WORD_W + 1)'(index);
    end
  end
  assign covered = touched_r[scan_r] | ~in_region;
  assign slice_last = scan_left_r <= (REGION_WORD_W + 1)'(SLICE_W);

  // lowest untouched even and odd word of the slice, even and odd words sit in different banks
  for (genvar parity = 0; parity < 2; parity++) begin : g_pick
    always_comb begin
      found[parity] = 1'b0;
      pick[parity]  = '0;
      for (int index = HALF - 1; index >= 0; index--) begin
        if (!covered[2*index+parity]) begin
          found[parity] = 1'b1;
          pick[parity]  = 4'(index);
        end
      end
    end

    assign lane[parity] = {pick[parity], 1'(parity)};

    // a request taking the same word this cycle has the word instead
    assign candidate[parity] = i_fill && !scan_done_r && found[parity] &&
        !(i_check && check_slice == scan_r && check_lane == lane[parity]);
  end

  // parity p of the slice lands in bank p xor the base bank
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign o_zero_valid[bank] = candidate[base_bank_r^1'(bank)];
    assign o_zero_addr[bank]  = scan_addr_r + ADDR_W'(lane[base_bank_r^1'(bank)]);
  end
  for (genvar parity = 0; parity < 2; parity++) begin : g_written
    assign written[parity] = i_zero_grant[base_bank_r^1'(parity)];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      touched_r <= '0;
    end else begin
      if (i_check && int'(check_slice) < SLICES) begin
        touched_r[check_slice][check_lane] <= 1'b1;
      end
      for (int parity = 0; parity < 2; parity++) begin
        if (written[parity]) begin
          touched_r[scan_r][lane[parity]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_r      <= '0;
      scan_left_r <= '0;
      scan_addr_r <= '0;
      scan_done_r <= 1'b1;
      base_bank_r <= 1'b0;
    end else if (i_clear) begin
      scan_r      <= '0;
      scan_left_r <= {1'b0, i_words};
      scan_addr_r <= i_base;
      scan_done_r <= 1'b0;
      base_bank_r <= i_base[0];
    end else if (i_fill && !scan_done_r && &covered) begin
      if (slice_last) begin
        scan_done_r <= 1'b1;
      end else begin
        scan_r      <= scan_r + 1'b1;
        scan_left_r <= scan_left_r - (REGION_WORD_W + 1)'(SLICE_W);
        scan_addr_r <= scan_addr_r + ADDR_W'(SLICE_W);
      end
    end
  end

  assign o_done = scan_done_r;

`ifndef SYNTHESIS
  for (genvar parity = 0; parity < 2; parity++) begin : g_assert
    a_zero_untouched :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      written[parity] |-> !touched_r[scan_r][lane[parity]] && in_region[lane[parity]]);
  end
  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_zero_grant & ~o_zero_valid) == '0);
  a_check_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_check |-> int'(check_slice) < SLICES);
`endif

endmodule
