module sop_ldpc_shift
  import sop_ldpc_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic [  Z_W-1:0]            i_z,
    input  logic [  Z_W-1:0]            i_delta,
    input  logic [LANES-1:0][APP_W-1:0] i_data,
    output logic                        o_valid,
    output logic [LANES-1:0][APP_W-1:0] o_data
);

endmodule
