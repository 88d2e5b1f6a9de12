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

    // first-touch lookup at the bank read, answered with the read data
    input  logic                     i_lookup,
    input  logic [REGION_WORD_W-1:0] i_lookup_word,
    output logic                     o_first,

    // zero fill, one candidate word per bank
    output logic [1:0]             o_zero_valid,
    output logic [1:0][ADDR_W-1:0] o_zero_addr,
    input  logic [1:0]             i_zero_grant,
    output logic                   o_done
);

  localparam int SLICE_W = 32;
  localparam int SLICES = (REGION_WORDS_MAX + SLICE_W - 1) / SLICE_W;
  localparam int ROW_W = $clog2(SLICES);
  localparam int HALF = SLICE_W / 2;
  localparam int PENDING = 2;

  // one row of the bit memory is one slice of 32 region words, a row not yet written reads as zeros
  logic [     SLICES-1:0]              row_valid_r;
  logic                                ram_rd_en;
  logic [      ROW_W-1:0]              ram_rd_addr;
  logic [    SLICE_W-1:0]              ram_rd_data;
  logic                                ram_wr_en;
  logic [      ROW_W-1:0]              ram_wr_addr;
  logic [    SLICE_W-1:0]              ram_wr_data;
  logic [    SLICE_W-1:0]              ram_wr_mask;

  // sets not yet in the memory, a write waits while its row is being read
  logic [    PENDING-1:0]              pend_valid_r;
  logic [    PENDING-1:0][  ROW_W-1:0] pend_row_r;
  logic [    PENDING-1:0][SLICE_W-1:0] pend_bits_r;
  logic [    PENDING-1:0]              pend_write;
  logic [    PENDING-1:0]              pend_free;
  logic [    PENDING-1:0]              pend_merge;
  logic [    PENDING-1:0]              pend_alloc;
  logic [    SLICE_W-1:0]              pend_hit;

  // row read last cycle
  logic                                read_valid_r;
  logic                                read_lookup_r;
  logic [      ROW_W-1:0]              read_row_r;
  logic [            4:0]              read_lane_r;
  logic [    SLICE_W-1:0]              read_bits;
  logic                                set;

  // zero fill over the region a slice at a time
  logic [      ROW_W-1:0]              scan_row_r;
  logic [    SLICE_W-1:0]              scan_bits_r;
  logic                                scan_loaded_r;
  logic                                scan_load;
  logic [REGION_WORD_W:0]              scan_left_r;
  logic [     ADDR_W-1:0]              scan_addr_r;
  logic                                scan_done_r;
  logic                                base_bank_r;
  logic [    SLICE_W-1:0]              in_region;
  logic [    SLICE_W-1:0]              covered;
  logic [            1:0]              found;
  logic [            1:0][        3:0] pick;
  logic [            1:0][        4:0] lane;
  logic [            1:0]              written;
  logic [    SLICE_W-1:0]              scan_set;
  logic                                slice_last;

  // reads, lookups first
  assign scan_load = i_fill && !scan_done_r && !scan_loaded_r && !i_lookup &&
      !(read_valid_r && !read_lookup_r);
  assign ram_rd_en = i_lookup || scan_load;
  assign ram_rd_addr = i_lookup ? ROW_W'(i_lookup_word[REGION_WORD_W-1:5]) : scan_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      read_valid_r  <= 1'b0;
      read_lookup_r <= 1'b0;
    end else begin
      read_valid_r  <= ram_rd_en;
      read_lookup_r <= i_lookup;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ram_rd_en) begin
      read_row_r  <= ram_rd_addr;
      read_lane_r <= i_lookup_word[4:0];
    end
  end

  always_comb begin
    pend_hit = '0;
    for (int entry = 0; entry < PENDING; entry++) begin
      if (pend_valid_r[entry] && pend_row_r[entry] == read_row_r) begin
        pend_hit = pend_hit | pend_bits_r[entry];
      end
    end
  end

  assign read_bits = (row_valid_r[read_row_r] ? ram_rd_data : '0) | pend_hit;
  assign o_first = !read_bits[read_lane_r];
  assign set = read_valid_r && read_lookup_r && o_first;

  // pending sets, one written a cycle when its row is not being read
  always_comb begin
    pend_write = '0;
    for (int entry = PENDING - 1; entry >= 0; entry--) begin
      if (pend_valid_r[entry] && !(ram_rd_en && pend_row_r[entry] == ram_rd_addr)) begin
        pend_write = '0;
        pend_write[entry] = 1'b1;
      end
    end
  end

  always_comb begin
    ram_wr_en   = 1'b0;
    ram_wr_addr = pend_row_r[0];
    ram_wr_data = '1;
    ram_wr_mask = pend_bits_r[0];
    for (int entry = 0; entry < PENDING; entry++) begin
      if (pend_write[entry]) begin
        ram_wr_en   = 1'b1;
        ram_wr_addr = pend_row_r[entry];
        ram_wr_data = row_valid_r[pend_row_r[entry]] ? '1 : pend_bits_r[entry];
        ram_wr_mask = row_valid_r[pend_row_r[entry]] ? pend_bits_r[entry] : '1;
      end
    end
  end

  // a set joins the entry of its row unless that entry is written now, else takes a free entry
  always_comb begin
    pend_merge = '0;
    pend_alloc = '0;
    for (int entry = 0; entry < PENDING; entry++) begin
      pend_free[entry] = !pend_valid_r[entry] || pend_write[entry];
      pend_merge[entry] = set && pend_valid_r[entry] && !pend_write[entry] &&
          pend_row_r[entry] == read_row_r;
    end
    for (int entry = PENDING - 1; entry >= 0; entry--) begin
      if (set && !(|pend_merge) && pend_free[entry]) begin
        pend_alloc = '0;
        pend_alloc[entry] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pend_valid_r <= '0;
      row_valid_r  <= '0;
    end else begin
      for (int entry = 0; entry < PENDING; entry++) begin
        if (pend_write[entry]) begin
          row_valid_r[pend_row_r[entry]] <= 1'b1;
        end
        if (pend_alloc[entry]) begin
          pend_valid_r[entry] <= 1'b1;
        end else if (pend_write[entry]) begin
          pend_valid_r[entry] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < PENDING; entry++) begin
      if (pend_alloc[entry]) begin
        pend_row_r[entry]  <= read_row_r;
        pend_bits_r[entry] <= SLICE_W'(1) << read_lane_r;
      end else if (pend_merge[entry]) begin
        pend_bits_r[entry][read_lane_r] <= 1'b1;
      end
    end
  end

  sop_ram_1r1w #(
      .DEPTH(SLICES),
      .WIDTH(SLICE_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(ram_wr_data),
      .i_wr_mask(ram_wr_mask),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(ram_rd_data)
  );

  // a word zeroed here and touched later is written again with zeros in the other lanes, so zero
  // fill keeps its own bits in the scan row and only the requests go into the memory
  always_comb begin
    for (int index = 0; index < SLICE_W; index++) begin
      in_region[index] = scan_left_r > (REGION_WORD_W + 1)'(index);
    end
  end
  assign covered = scan_bits_r | ~in_region;
  assign slice_last = scan_left_r <= (REGION_WORD_W + 1)'(SLICE_W);

  // lowest open even and odd word of the slice, even and odd words sit in different banks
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
    assign written[parity] = i_zero_grant[base_bank_r^1'(parity)];
  end

  // parity p of the slice lands in bank p xor the base bank
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign o_zero_valid[bank] = i_fill && scan_loaded_r && found[base_bank_r^1'(bank)];
    assign o_zero_addr[bank]  = scan_addr_r + ADDR_W'(lane[base_bank_r^1'(bank)]);
  end

  always_comb begin
    scan_set = '0;
    if (set && read_row_r == scan_row_r) begin
      scan_set[read_lane_r] = 1'b1;
    end
    for (int parity = 0; parity < 2; parity++) begin
      if (written[parity]) begin
        scan_set[lane[parity]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_row_r    <= '0;
      scan_left_r   <= '0;
      scan_addr_r   <= '0;
      scan_done_r   <= 1'b1;
      scan_loaded_r <= 1'b0;
      base_bank_r   <= 1'b0;
    end else if (i_clear) begin
      scan_row_r    <= '0;
      scan_left_r   <= {1'b0, i_words};
      scan_addr_r   <= i_base;
      scan_done_r   <= 1'b0;
      scan_loaded_r <= 1'b0;
      base_bank_r   <= i_base[0];
    end else if (read_valid_r && !read_lookup_r) begin
      scan_loaded_r <= 1'b1;
      scan_bits_r   <= read_bits | scan_set;
    end else if (scan_loaded_r) begin
      scan_bits_r <= scan_bits_r | scan_set;
      if (&covered) begin
        scan_loaded_r <= 1'b0;
        if (slice_last) begin
          scan_done_r <= 1'b1;
        end else begin
          scan_row_r  <= scan_row_r + 1'b1;
          scan_left_r <= scan_left_r - (REGION_WORD_W + 1)'(SLICE_W);
          scan_addr_r <= scan_addr_r + ADDR_W'(SLICE_W);
        end
      end
    end
  end

  assign o_done = scan_done_r;

`ifndef SYNTHESIS
  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_zero_grant & ~o_zero_valid) == '0);
  a_lookup_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lookup |-> int'(i_lookup_word[REGION_WORD_W-1:5]) < SLICES);
  a_pending_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) set |-> |pend_merge || |pend_alloc);
  a_pending_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    &pend_valid_r |-> pend_row_r[0] != pend_row_r[1]);
  a_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(ram_wr_en && ram_rd_en && ram_wr_addr == ram_rd_addr));
`endif

endmodule
