module sop_tb_result_sink
  import sop_pkg::*;
  import sop_tb_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  longint              i_cycle,
    input  logic                i_tvalid,
    output logic                o_tready,
    input  logic   [WORD_W-1:0] i_tdata,
    input  logic                i_tlast
);

  // knobs
  int ready_percent = 100;
  bit vary_ready = 1'b0;
  bit stall = 1'b0;
  bit hold_after_header = 1'b0;

  // TREADY held low after a header while hold_after_header is set
  bit held;

  // low until the first sample, so the random start-up values are ignored
  logic rst_n_s = 1'b0;
  logic tvalid_s;
  logic tready_s;
  logic [WORD_W-1:0] tdata_s;
  logic tlast_s;

  logic [WORD_W-1:0] beats[$];
  longint first_cycle;

  initial
    forever begin
      @(negedge i_clk);
      rst_n_s  = i_rst_n;
      tvalid_s = i_tvalid;
      tready_s = o_tready;
      tdata_s  = i_tdata;
      tlast_s  = i_tlast;
    end

  initial begin
    o_tready = 1'b0;
    held = 1'b0;
    first_cycle = 0;
  end

  // The port is served only while a caller waits in receive, so the
  // testbench keeps one process calling it in a loop.
  task automatic receive(output logic [WORD_W-1:0] packet[$], output longint header_cycle);
    bit done = 1'b0;
    while (!done) begin
      @(posedge i_clk);
      if (!rst_n_s) begin
        beats.delete();
        held = 1'b0;
      end else if (tvalid_s && tready_s) begin
        if (beats.size() == 0) first_cycle = i_cycle;
        beats.push_back(tdata_s);
        if (tlast_s) begin
          packet = beats;
          header_cycle = first_cycle;
          beats.delete();
          done = 1'b1;
          if (vary_ready) ready_percent = 100 - percent_pick();
        end else if (beats.size() == 1 && hold_after_header) begin
          held = 1'b1;
        end
      end
      o_tready <= !stall && !held && chance(ready_percent);
    end
  endtask

endmodule
