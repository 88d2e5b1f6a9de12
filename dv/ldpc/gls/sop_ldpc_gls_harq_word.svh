// HARQ word through the macro models of the netlist, whose banks each tile
// two rows of five 2048 x 39 macros
function automatic logic [HARQ_W-1:0] harq_word(int address);
  int index = address / 2 % 2048;
  int tile = 2 * (address % 2) + address / 4096;
  logic [194:0] word;
  case (tile)
    0: begin
      word = {
        u_dut.u_harq.u_bank0.\g_tiled.g_row[0].g_col[4].g_2048x39.u_macro .mem[index],
        u_dut.u_harq.u_bank0.\g_tiled.g_row[0].g_col[3].g_2048x39.u_macro .mem[index],
        u_dut.u_harq.u_bank0.\g_tiled.g_row[0].g_col[2].g_2048x39.u_macro .mem[index],
        u_dut.u_harq.u_bank0.\g_tiled.g_row[0].g_col[1].g_2048x39.u_macro .mem[index],
        u_dut.u_harq.u_bank0.\g_tiled.g_row[0].g_col[0].g_2048x39.u_macro .mem[index]
      };
    end
    1: begin
      word = {
        u_dut.u_harq.u_bank0.\g_tiled.g_row[1].g_col[4].g_2048x39.u_macro .mem[index],
        u_dut.u_harq.u_bank0.\g_tiled.g_row[1].g_col[3].g_2048x39.u_macro .mem[index],
        u_dut.u_harq.u_bank0.\g_tiled.g_row[1].g_col[2].g_2048x39.u_macro .mem[index],
        u_dut.u_harq.u_bank0.\g_tiled.g_row[1].g_col[1].g_2048x39.u_macro .mem[index],
        u_dut.u_harq.u_bank0.\g_tiled.g_row[1].g_col[0].g_2048x39.u_macro .mem[index]
      };
    end
    2: begin
      word = {
        u_dut.u_harq.u_bank1.\g_tiled.g_row[0].g_col[4].g_2048x39.u_macro .mem[index],
        u_dut.u_harq.u_bank1.\g_tiled.g_row[0].g_col[3].g_2048x39.u_macro .mem[index],
        u_dut.u_harq.u_bank1.\g_tiled.g_row[0].g_col[2].g_2048x39.u_macro .mem[index],
        u_dut.u_harq.u_bank1.\g_tiled.g_row[0].g_col[1].g_2048x39.u_macro .mem[index],
        u_dut.u_harq.u_bank1.\g_tiled.g_row[0].g_col[0].g_2048x39.u_macro .mem[index]
      };
    end
    default: begin
      word = {
        u_dut.u_harq.u_bank1.\g_tiled.g_row[1].g_col[4].g_2048x39.u_macro .mem[index],
        u_dut.u_harq.u_bank1.\g_tiled.g_row[1].g_col[3].g_2048x39.u_macro .mem[index],
        u_dut.u_harq.u_bank1.\g_tiled.g_row[1].g_col[2].g_2048x39.u_macro .mem[index],
        u_dut.u_harq.u_bank1.\g_tiled.g_row[1].g_col[1].g_2048x39.u_macro .mem[index],
        u_dut.u_harq.u_bank1.\g_tiled.g_row[1].g_col[0].g_2048x39.u_macro .mem[index]
      };
    end
  endcase
  return word[HARQ_W-1:0];
endfunction
