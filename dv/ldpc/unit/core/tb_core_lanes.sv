module tb_core_lanes
  import sop_ldpc_pkg::*;
  import tb_core_pkg::*;
(
    input logic           i_clk,
    input logic           i_rst_n,
    input logic           i_start,
    input logic [Z_W-1:0] i_z,

    input logic                               i_issue_valid,
    input lane_issue_t                        i_issue,
    input logic        [LANES-1:0][APP_W-1:0] i_app,

    input  logic                               i_write_valid,
    input  lane_write_t                        i_write,
    output logic        [LANES-1:0][APP_W-1:0] o_app_new,

    output logic o_parity_valid,
    output logic o_parity_ok,
    output logic o_flip_valid,
    output logic o_flip
);

  localparam int STAGES = ISSUE_TO_APP;

  typedef struct {
    lane_issue_t                 issue;
    int                          iteration;
    logic [LANES-1:0][APP_W-1:0] app_new;
    logic [LANES-1:0]            hard;
  } entry_t;

  logic        [STAGES-1:0] pipe_valid;
  lane_issue_t              pipe_issue      [STAGES];
  int                       pipe_iteration  [STAGES];
  int                       issue_iteration;
  entry_t                   fifo            [     $];
  logic                     write_valid;
  entry_t                   write_entry;

  function automatic entry_t at_v(lane_issue_t issue, int iteration);
    entry_t entry;
    entry.issue     = issue;
    entry.iteration = iteration;
    for (int lane = 0; lane < LANES; lane++) begin
      entry.hard[lane] = i_app[lane][APP_W-1];
      if (lane < int'(i_z)) begin
        entry.app_new[lane] = app_update(i_app[lane], int'(issue.index), lane);
      end else begin
        entry.app_new[lane] = APP_W'($urandom);
      end
    end
    return entry;
  endfunction

  function automatic void report(string text);
    $display("lanes: %s", text);
    lane_errors++;
  endfunction

  // iter0 is not part of the write
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit same_edge(lane_write_t write, lane_issue_t issue);
    return write.slot == issue.slot && write.index == issue.index && write.layer == issue.layer
        && write.pos == issue.pos && write.first == issue.first && write.last == issue.last;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic bit layer_at_v(logic [LAYER_W-1:0] layer);
    foreach (fifo[k]) begin
      if (fifo[k].issue.layer == layer && fifo[k].issue.last) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      pipe_valid      <= '0;
      issue_iteration <= 0;
      write_valid     <= 1'b0;
      o_parity_valid  <= 1'b0;
      o_flip_valid    <= 1'b0;
      fifo.delete();
    end else begin
      // phase 2, P then W two cycles later
      write_valid <= 1'b0;
      if (i_write_valid) begin
        if (fifo.size() == 0) begin
          report($sformatf("write of edge %0d with nothing at V", i_write.index));
        end else begin
          if (!same_edge(i_write, fifo[0].issue)) begin
            report($sformatf(
                   "write of edge %0d layer %0d slot %0d, expected edge %0d slot %0d",
                   i_write.index,
                   i_write.layer,
                   i_write.slot,
                   fifo[0].issue.index,
                   fifo[0].issue.slot
                   ));
          end
          if (!layer_at_v(i_write.layer)) begin
            report($sformatf("write of layer %0d before its last edge was at V", i_write.layer));
          end
          write_valid <= 1'b1;
          write_entry <= fifo.pop_front();
        end
      end
      o_flip_valid <= write_valid;
      o_app_new    <= write_entry.app_new;
      o_flip       <= flip[write_entry.iteration][int'(write_entry.issue.index)];

      // phase 1, V three cycles after the issue
      if (pipe_valid[STAGES-1]) begin
        fifo.push_back(at_v(pipe_issue[STAGES-1], pipe_iteration[STAGES-1]));
        if (fifo.size() > 64) begin
          report("V2C FIFO overflow");
        end
      end
      o_parity_valid <= pipe_valid[STAGES-1] && pipe_issue[STAGES-1].last;
      o_parity_ok <= !parity_fail[pipe_iteration[STAGES-1]][pipe_issue[STAGES-1].layer];

      pipe_valid <= {pipe_valid[STAGES-2:0], i_issue_valid};
      for (int stage = STAGES - 1; stage > 0; stage--) begin
        pipe_issue[stage]     <= pipe_issue[stage-1];
        pipe_iteration[stage] <= pipe_iteration[stage-1];
      end
      pipe_issue[0]     <= i_issue;
      pipe_iteration[0] <= issue_iteration;
      if (i_issue_valid && i_issue.last && int'(i_issue.layer) == layers - 1) begin
        issue_iteration <= issue_iteration + 1;
      end
    end
  end

endmodule
