module tb_core_shift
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

  logic                        valid_r;
  logic [  Z_W-1:0]            z_r;
  logic [  Z_W-1:0]            delta_r;
  logic [LANES-1:0][APP_W-1:0] data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      o_valid <= 1'b0;
    end else begin
      valid_r <= i_valid;
      o_valid <= valid_r;
    end
    z_r     <= i_z;
    delta_r <= i_delta;
    data_r  <= i_data;
    for (int lane = 0; lane < LANES; lane++) begin
      o_data[lane] <= (lane < int'(z_r)) ? data_r[(lane+int'(delta_r))%int'(z_r)] : '0;
    end
  end

endmodule
