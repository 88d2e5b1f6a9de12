module sop_ldpc_output_crc
  import sop_ldpc_pkg::*;
  import sop_ldpc_tables_pkg::*;
#(
    parameter int DATA_W = 64
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_valid,
    input  logic              i_first,
    input  crc_e              i_crc,
    input  logic [DATA_W-1:0] i_data,
    output logic              o_zero
);

  localparam int STATE_W = 24;

  typedef logic [STATE_W-1:0][DATA_W-1:0] matrix_t;

  // DATA_W steps of the serial register from a zero state, data bit 0 first, as a
  // matrix over the data bits. The serial form is run on unit vectors at elaboration.
  function automatic matrix_t step_matrix(input logic [STATE_W-1:0] poly);
    matrix_t term;
    logic [DATA_W-1:0] feedback;
    term = '0;
    for (int i = 0; i < DATA_W; i++) begin
      feedback = term[STATE_W-1] ^ (DATA_W'(1) << i);
      for (int k = STATE_W - 1; k > 0; k--) begin
        term[k] = term[k-1] ^ (poly[k] ? feedback : '0);
      end
      term[0] = poly[0] ? feedback : '0;
    end
    return term;
  endfunction

  // Every polynomial is aligned to the top of the 24-bit register. CRC16 then runs with
  // its polynomial times x^8, so its remainder sits in the upper 16 bits and the lower 8
  // stay zero.
  localparam matrix_t CRC16_STEP = step_matrix(STATE_W'(CRC16_POLY) << (STATE_W - CRC16_W));
  localparam matrix_t CRC24A_STEP = step_matrix(STATE_W'(CRC24A_POLY) << (STATE_W - CRC24A_W));
  localparam matrix_t CRC24B_STEP = step_matrix(STATE_W'(CRC24B_POLY) << (STATE_W - CRC24B_W));

  logic [ DATA_W-1:0] folded;
  logic [STATE_W-1:0] state_r;
  logic [STATE_W-1:0] next_16;
  logic [STATE_W-1:0] next_24a;
  logic [STATE_W-1:0] next_24b;

  // The remainder is added to the first 24 data bits, highest bit first, because a
  // register that starts from R is the zero register fed with R ahead of the data.
  // A code block starts from zero with its first word.
  always_comb begin
    folded = i_data;
    if (!i_first) begin
      for (int k = 0; k < STATE_W; k++) begin
        folded[k] = i_data[k] ^ state_r[STATE_W-1-k];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < STATE_W; k++) begin
      next_16[k]  = ^(folded & CRC16_STEP[k]);
      next_24a[k] = ^(folded & CRC24A_STEP[k]);
      next_24b[k] = ^(folded & CRC24B_STEP[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '0;
    end else if (i_valid) begin
      case (i_crc)
        CRC_16:  state_r <= next_16;
        CRC_24A: state_r <= next_24a;
        CRC_24B: state_r <= next_24b;
        default: state_r <= '0;
      endcase
    end
  end

  assign o_zero = (state_r == '0);

`ifndef SYNTHESIS
  a_crc16_low_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_first && i_crc == CRC_16 |-> state_r[STATE_W-CRC16_W-1:0] == '0);
`endif

endmodule
