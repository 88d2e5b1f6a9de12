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
  localparam int TERMS = STATE_W + DATA_W;

  typedef logic [STATE_W-1:0][TERMS-1:0] matrix_t;

  // one DATA_W-bit step of the serial register, data bit 0 first, as a matrix over
  // {data, state}. The serial form is run on unit vectors at elaboration.
  function automatic matrix_t step_matrix(input int width, input logic [STATE_W-1:0] poly);
    matrix_t term;
    logic [TERMS-1:0] feedback;
    for (int k = 0; k < STATE_W; k++) begin
      term[k] = (k < width) ? TERMS'(1) << k : '0;
    end
    for (int i = 0; i < DATA_W; i++) begin
      feedback = term[width-1] ^ (TERMS'(1) << (STATE_W + i));
      for (int k = width - 1; k > 0; k--) begin
        term[k] = term[k-1] ^ (poly[k] ? feedback : '0);
      end
      term[0] = poly[0] ? feedback : '0;
    end
    return term;
  endfunction

  localparam matrix_t CRC16_STEP = step_matrix(CRC16_W, STATE_W'(CRC16_POLY));
  localparam matrix_t CRC24A_STEP = step_matrix(CRC24A_W, STATE_W'(CRC24A_POLY));
  localparam matrix_t CRC24B_STEP = step_matrix(CRC24B_W, STATE_W'(CRC24B_POLY));

  logic [  TERMS-1:0] terms;
  logic [STATE_W-1:0] state_r;
  logic [STATE_W-1:0] next_16;
  logic [STATE_W-1:0] next_24a;
  logic [STATE_W-1:0] next_24b;

  // the remainder of a code block starts at zero with its first word
  assign terms = {i_data, i_first ? STATE_W'(0) : state_r};

  always_comb begin
    for (int k = 0; k < STATE_W; k++) begin
      next_16[k]  = ^(terms & CRC16_STEP[k]);
      next_24a[k] = ^(terms & CRC24A_STEP[k]);
      next_24b[k] = ^(terms & CRC24B_STEP[k]);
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
  a_crc16_high_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_first && i_crc == CRC_16 |-> state_r[STATE_W-1:CRC16_W] == '0);
`endif

endmodule
