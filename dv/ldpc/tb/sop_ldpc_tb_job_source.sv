module sop_ldpc_tb_job_source
  import sop_ldpc_tb_pkg::*;
(
    input  logic                i_clk,
    input  longint              i_cycle,
    output logic                o_tvalid,
    input  logic                i_tready,
    output logic   [DATA_W-1:0] o_tdata
);

  // knobs
  int gap_percent = 0;
  bit vary_gaps = 1'b0;
  int hold_id = -1;
  longint start_cycle = 0;

  // descriptor on the port
  bit busy;
  bit between_beats;
  int wait_cycles;

  int id_queue[$];
  logic [DATA_W-1:0] beat_queue[$];
  longint first_accepted[int];
  longint second_accepted[int];
  int generation = 0;
  logic tready_s;

  function automatic void push(int id, logic [DATA_W-1:0] beat0, logic [DATA_W-1:0] beat1);
    id_queue.push_back(id);
    beat_queue.push_back(beat0);
    beat_queue.push_back(beat1);
  endfunction

  // Abandons the descriptor on the port and drops TVALID at once, because the
  // port must not offer a beat while the block is in reset.
  function automatic void flush();
    generation++;
    id_queue.delete();
    beat_queue.delete();
    o_tvalid = 1'b0;
  endfunction

  function automatic int pending();
    return id_queue.size();
  endfunction

  function automatic longint first_cycle(int id);
    return first_accepted.exists(id) ? first_accepted[id] : -1;
  endfunction

  function automatic longint second_cycle(int id);
    return second_accepted.exists(id) ? second_accepted[id] : -1;
  endfunction

  initial
    forever begin
      @(negedge i_clk);
      tready_s = i_tready;
    end

  task automatic run();
    int id;
    logic [DATA_W-1:0] beats[2];
    int start_generation;
    o_tvalid = 1'b0;
    o_tdata = '0;
    busy = 1'b0;
    between_beats = 1'b0;
    wait_cycles = 0;
    forever begin
      while (id_queue.size() == 0 || i_cycle < start_cycle) @(posedge i_clk);
      id = id_queue.pop_front();
      beats[0] = beat_queue.pop_front();
      beats[1] = beat_queue.pop_front();
      start_generation = generation;
      busy = 1'b1;
      if (vary_gaps) gap_percent = percent_pick();

      for (int beat = 0; beat < 2; beat++) begin
        // the descriptor named by hold_id waits between its beats until a flush
        while ((chance(
            gap_percent
        ) || (beat == 1 && id == hold_id)) && start_generation == generation) begin
          o_tvalid <= 1'b0;
          o_tdata  <= random_word();
          @(posedge i_clk);
        end
        if (start_generation != generation) break;

        o_tvalid <= 1'b1;
        o_tdata  <= beats[beat];
        wait_cycles = 0;
        do begin
          @(posedge i_clk);
          if (!tready_s) wait_cycles++;
        end while (!tready_s && start_generation == generation);
        if (start_generation != generation) break;

        if (beat == 0) first_accepted[id] = i_cycle;
        else second_accepted[id] = i_cycle;
        between_beats = (beat == 0);
      end
      between_beats = 1'b0;

      // TVALID stays high into the next descriptor when one is waiting
      if (id_queue.size() == 0 || start_generation != generation) begin
        o_tvalid <= 1'b0;
        o_tdata  <= random_word();
      end
      wait_cycles = 0;
      busy = 1'b0;
    end
  endtask

endmodule
