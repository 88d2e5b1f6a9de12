module tb_pe;
  import sop_pkg::*;

  localparam int MAG_W = LLR_W - 1;
  localparam int CODES = 1 << LLR_W;
  localparam int SHOWN = 10;

  logic [LANES-1:0][LLR_W-1:0] a;
  logic [LANES-1:0][LLR_W-1:0] b;
  logic                        g;
  logic [LANES-1:0]            u;
  logic [LANES-1:0][LLR_W-1:0] llr;

  logic [LLR_W-1:0]            want;
  logic                        ok;
  int                          passed = 0;
  int                          failed = 0;

  sop_scu_pe dut (
      .i_a  (a),
      .i_b  (b),
      .i_g  (g),
      .i_u  (u),
      .o_llr(llr)
  );

  function automatic int to_int(logic [LLR_W-1:0] value);
    return value[LLR_W-1] ? -int'(value[MAG_W-1:0]) : int'(value[MAG_W-1:0]);
  endfunction

  function automatic int magnitude(int value);
    return value < 0 ? -value : value;
  endfunction

  // f is min-sum and g is a saturated sum or difference. A zero result of g
  // takes the sign of a after the u negation, and a zero result of f the
  // product of the signs.
  function automatic logic [LLR_W-1:0] expected(logic [LLR_W-1:0] value_a,
                                                logic [LLR_W-1:0] value_b, logic is_g, logic bit_u);
    int   x;
    int   y;
    int   result;
    logic sign;

    x = to_int(value_a);
    y = to_int(value_b);
    if (!is_g) begin
      result = magnitude(x) < magnitude(y) ? magnitude(x) : magnitude(y);
      return {value_a[LLR_W-1] ^ value_b[LLR_W-1], MAG_W'(result)};
    end

    result = bit_u ? y - x : y + x;
    if (result > LLR_MAX) result = LLR_MAX;
    if (result < -LLR_MAX) result = -LLR_MAX;
    sign = result < 0 || (result == 0 && (value_a[LLR_W-1] ^ bit_u));
    return {sign, MAG_W'(magnitude(result))};
  endfunction

  // each lane sees every combination, in its own order
  initial begin
    for (int mode = 0; mode < 2; mode++) begin
      for (int flip = 0; flip < 2; flip++) begin
        for (int first = 0; first < CODES; first++) begin
          for (int second = 0; second < CODES; second++) begin
            g = mode[0];
            for (int k = 0; k < LANES; k++) begin
              a[k] = LLR_W'(first ^ (k * 37));
              b[k] = LLR_W'(second ^ (k * 91));
              u[k] = flip[0] ^ k[0];
            end
            #1;

            ok = 1'b1;
            for (int k = 0; k < LANES; k++) begin
              want = expected(a[k], b[k], g, u[k]);
              if (llr[k] !== want) begin
                ok = 1'b0;
                if (failed < SHOWN) begin
                  $display("lane %0d g=%0b u=%0b a=%02h b=%02h: got %02h, expected %02h", k, g,
                           u[k], a[k], b[k], llr[k], want);
                end
              end
            end

            if (ok) passed++;
            else failed++;
          end
        end
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
