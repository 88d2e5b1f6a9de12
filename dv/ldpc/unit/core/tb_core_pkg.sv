package tb_core_pkg;
  import sop_ldpc_pkg::*;

  localparam int ITERS = 64;
  localparam int LAYER_LIMIT = 64;
  localparam int EDGE_LIMIT = 1024;

  // edge table of the decoded layers, shifts already reduced mod Z
  int layers;
  int edges;
  int z;
  int layer_start[LAYER_LIMIT+1];
  int edge_col[EDGE_LIMIT];
  int edge_shift[EDGE_LIMIT];
  int edge_layer[EDGE_LIMIT];
  int edge_pos[EDGE_LIMIT];

  // what the lanes stand-in reports, per iteration
  bit parity_fail[ITERS][LAYER_LIMIT];
  bit flip[ITERS][EDGE_LIMIT];

  // order errors found by the lanes stand-in
  int lane_errors;

  // percentage of cycles in which the graph stand-in offers nothing
  int gap_percent;

  function automatic int sat127(int value);
    if (value > APP_MAX) return APP_MAX;
    if (value < -APP_MAX) return -APP_MAX;
    return value;
  endfunction

  // the lanes stand-in's update, a function of the edge and the lane only
  function automatic logic [APP_W-1:0] app_update(logic [APP_W-1:0] app, int index, int lane);
    return APP_W'(sat127(int'($signed(app)) + ((index + lane) % 5) - 2));
  endfunction

endpackage
