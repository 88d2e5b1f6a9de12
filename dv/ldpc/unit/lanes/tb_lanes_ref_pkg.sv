// Class members are set and read through handles, which the lint does not trace, and
// int arguments that index arrays never read their upper bits.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off DECLFILENAME */
package tb_lanes_ref_pkg;
  import sop_ldpc_pkg::*;

  localparam int MAG_CAP = (1 << MSG_W) - 1;

  function automatic int sat_app(int value);
    if (value > APP_MAX) return APP_MAX;
    if (value < -APP_MAX) return -APP_MAX;
    return value;
  endfunction

  function automatic int abs_int(int value);
    return value < 0 ? -value : value;
  endfunction

  // one pass of one layer over all lanes, from its APP values at V to its new APP values
  class layer_calc;
    int degree;
    int z;
    int app[DEGREE_MAX][LANES];
    int v2c[DEGREE_MAX][LANES];
    int c2v_new[DEGREE_MAX][LANES];
    int app_new[DEGREE_MAX][LANES];
    bit flip[DEGREE_MAX];
    bit parity_ok;

    // seen in this layer, for the coverage summary
    bit v2c_saturated;
    bit app_new_saturated;
    bit clamped;
    bit tie;

    function new(int degree_value, int z_value);
      degree = degree_value;
      z = z_value;
    endfunction

    // the minimum search over the layer, written as a plain search rather than as
    // the running update: min1 and its first position, then the least of the others
    function void finish();
      int mag[DEGREE_MAX];
      int min1;
      int min2;
      int position;
      bit product;
      bit parity;
      int chosen;
      int scaled;

      parity_ok = 1'b1;
      for (int pos = 0; pos < degree; pos++) begin
        flip[pos] = 1'b0;
      end

      for (int lane = 0; lane < LANES; lane++) begin
        min1 = MAG_CAP;
        position = -1;
        product = 1'b0;
        parity = 1'b0;
        for (int pos = 0; pos < degree; pos++) begin
          mag[pos] = abs_int(v2c[pos][lane]);
          if (mag[pos] > MAG_CAP) begin
            mag[pos] = MAG_CAP;
            clamped  = 1'b1;
          end
          product ^= v2c[pos][lane] < 0;
          parity ^= app[pos][lane] < 0;
        end
        for (int pos = 0; pos < degree; pos++) begin
          if (mag[pos] < min1) begin
            min1 = mag[pos];
          end
        end
        for (int pos = 0; pos < degree; pos++) begin
          if (mag[pos] == min1) begin
            position = pos;
            break;
          end
        end
        min2 = MAG_CAP;
        for (int pos = 0; pos < degree; pos++) begin
          if (pos != position && mag[pos] < min2) begin
            min2 = mag[pos];
          end
        end
        if (min1 == min2 && min1 < MAG_CAP) begin
          tie = 1'b1;
        end

        for (int pos = 0; pos < degree; pos++) begin
          chosen = (pos == position) ? min2 : min1;
          scaled = (3 * chosen) / 4;
          c2v_new[pos][lane] = (product ^ (v2c[pos][lane] < 0)) ? -scaled : scaled;
          app_new[pos][lane] = sat_app(v2c[pos][lane] + c2v_new[pos][lane]);
          if (abs_int(v2c[pos][lane] + c2v_new[pos][lane]) > APP_MAX) begin
            app_new_saturated = 1'b1;
          end
          if (lane < z && ((app_new[pos][lane] < 0) != (app[pos][lane] < 0))) begin
            flip[pos] = 1'b1;
          end
        end

        if (lane < z && parity) begin
          parity_ok = 1'b0;
        end
      end
    endfunction
  endclass

  // the C2V message of every edge and lane from the last pass over its layer
  class lanes_model;
    int c2v[EDGES_MAX][LANES];

    function void clear();
      for (int index = 0; index < EDGES_MAX; index++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          c2v[index][lane] = 0;
        end
      end
    endfunction

    function int c2v_old(int index, int lane, bit iter0);
      return iter0 ? 0 : c2v[index][lane];
    endfunction

    // phase 1 of one edge: V2C = APP - C2V_old, saturated
    function void visit(layer_calc calc, int pos, int index, bit iter0, int app[LANES]);
      int difference;
      for (int lane = 0; lane < LANES; lane++) begin
        difference = app[lane] - c2v_old(index, lane, iter0);
        calc.app[pos][lane] = app[lane];
        calc.v2c[pos][lane] = sat_app(difference);
        if (abs_int(difference) > APP_MAX) begin
          calc.v2c_saturated = 1'b1;
        end
      end
    endfunction

    // phase 2 of one edge stores its new C2V for the next iteration
    function void commit(layer_calc calc, int pos, int index);
      for (int lane = 0; lane < LANES; lane++) begin
        c2v[index][lane] = calc.c2v_new[pos][lane];
      end
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
