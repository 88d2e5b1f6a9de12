module select_net_formal (
    input logic            i_clk,
    input logic [7:0]      i_dead,
    input logic [7:0][3:0] i_metric,
    input logic [7:0][2:0] i_index
);

  localparam int L = 4;
  localparam int METRIC_W = 4;
  localparam int INDEX_W = 3;
  localparam int PAIR_W = 2;
  localparam int KEY_W = 1 + METRIC_W + INDEX_W;
  localparam int ELEMENT_W = KEY_W + PAIR_W;

  logic                          out_valid;
  logic [  L-1:0]                out_dead;
  logic [  L-1:0][ METRIC_W-1:0] out_metric;
  logic [  L-1:0][  INDEX_W-1:0] out_index;
  logic [  L-1:0][   PAIR_W-1:0] out_pair;

  logic [2*L-1:0][ELEMENT_W-1:0] inputs;
  logic [  L-1:0][ELEMENT_W-1:0] kept;
  logic                          pairs_ordered;
  logic                          kept_smallest;
  logic                          kept_from_inputs;

  sop_select_net #(
      .L         (L),
      .METRIC_W  (METRIC_W),
      .PIPE_AFTER(32'd0)
  ) u_net (
      .i_clk   (i_clk),
      .i_rst_n (1'b1),
      .i_valid (1'b1),
      .i_dead  (i_dead),
      .i_metric(i_metric),
      .i_index (i_index),
      .o_valid (out_valid),
      .o_dead  (out_dead),
      .o_metric(out_metric),
      .o_index (out_index),
      .o_pair  (out_pair)
  );

  for (genvar c = 0; c < 2 * L; c++) begin : g_inputs
    assign inputs[c] = {i_dead[c], i_metric[c], i_index[c], PAIR_W'(c / 2)};
  end

  for (genvar k = 0; k < L; k++) begin : g_kept
    assign kept[k] = {out_dead[k], out_metric[k], out_index[k], out_pair[k]};
  end

  // sibling pairs enter in key order
  always_comb begin
    pairs_ordered = 1'b1;
    for (int p = 0; p < L; p++) begin
      if (inputs[2*p][ELEMENT_W-1:PAIR_W] > inputs[2*p+1][ELEMENT_W-1:PAIR_W]) begin
        pairs_ordered = 1'b0;
      end
    end
  end

  // For every input key x, the kept keys at or below x must number
  // min(inputs at or below x, L), and the kept elements must be a sub-multiset
  // of the inputs. Together these hold exactly when the kept keys are the L
  // smallest, ties included.
  always_comb begin
    logic [4:0] inputs_at_or_below;
    logic [4:0] kept_at_or_below;
    logic [4:0] same_kept;
    logic [4:0] same_inputs;
    kept_smallest = 1'b1;
    kept_from_inputs = 1'b1;
    for (int x = 0; x < 2 * L; x++) begin
      inputs_at_or_below = '0;
      kept_at_or_below   = '0;
      for (int c = 0; c < 2 * L; c++) begin
        if (inputs[c][ELEMENT_W-1:PAIR_W] <= inputs[x][ELEMENT_W-1:PAIR_W]) begin
          inputs_at_or_below = inputs_at_or_below + 5'd1;
        end
      end
      for (int k = 0; k < L; k++) begin
        if (kept[k][ELEMENT_W-1:PAIR_W] <= inputs[x][ELEMENT_W-1:PAIR_W]) begin
          kept_at_or_below = kept_at_or_below + 5'd1;
        end
      end
      if (kept_at_or_below != ((inputs_at_or_below < 5'(L)) ? inputs_at_or_below : 5'(L))) begin
        kept_smallest = 1'b0;
      end
    end
    for (int k = 0; k < L; k++) begin
      same_kept   = '0;
      same_inputs = '0;
      for (int m = 0; m < L; m++) begin
        if (kept[m] == kept[k]) begin
          same_kept = same_kept + 5'd1;
        end
      end
      for (int c = 0; c < 2 * L; c++) begin
        if (inputs[c] == kept[k]) begin
          same_inputs = same_inputs + 5'd1;
        end
      end
      if (same_kept > same_inputs) begin
        kept_from_inputs = 1'b0;
      end
    end
  end

  always_comb begin
    assume (pairs_ordered);
    assert (out_valid);
    assert (kept_smallest);
    assert (kept_from_inputs);
  end

endmodule
