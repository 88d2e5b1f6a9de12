module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  localparam int DEPTH = 64;

  logic [255:0] mem[DEPTH];

  // an unknown enable or address spoils the whole array
  always_ff @(posedge clk) begin
    if ($isunknown(ce_in & we_in) || (ce_in && we_in && $isunknown(addr_in))) begin
      for (int row = 0; row < DEPTH; row++) mem[row] <= 'x;
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // read data held while not read
  always_ff @(posedge clk) begin
    if ($isunknown(ce_in & !we_in) || (ce_in && !we_in && $isunknown(addr_in))) begin
      rd_out <= 'x;
    end else if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
