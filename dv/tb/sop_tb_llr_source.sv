module sop_tb_llr_source
  import sop_pkg::*;
  import sop_tb_pkg::*;
(
    input  logic                i_clk,
    input  longint              i_cycle,
    output logic                o_tvalid,
    input  logic                i_tready,
    output logic   [WORD_W-1:0] o_tdata,
    output logic                o_tlast
);

  // knobs
  int gap_percent = 0;
  bit vary_gaps = 1'b0;

  // packet on the port
  bit busy;
  int id;
  int beats_sent;
  int beats_total;

  int id_queue[$];
  int e_queue[$];
  int length_queue[$];
  logic [WORD_W-1:0] beat_queue[$];
  longint first_beat[int];
  longint last_beat[int];
  int generation = 0;
  logic tready_s;

  // TLAST goes on the last beat given, so a packet of another length than
  // ceil(e/8) beats ends early or late
  function automatic void push(int packet_id, int e, logic [WORD_W-1:0] beats[$]);
    id_queue.push_back(packet_id);
    e_queue.push_back(e);
    length_queue.push_back(beats.size());
    foreach (beats[i]) beat_queue.push_back(beats[i]);
  endfunction

  // drops the queue and abandons the packet on the port
  function automatic void flush();
    generation++;
    id_queue.delete();
    e_queue.delete();
    length_queue.delete();
    beat_queue.delete();
  endfunction

  function automatic int pending();
    return id_queue.size();
  endfunction

  function automatic longint first_beat_cycle(int packet_id);
    return first_beat.exists(packet_id) ? first_beat[packet_id] : -1;
  endfunction

  function automatic longint last_beat_cycle(int packet_id);
    return last_beat.exists(packet_id) ? last_beat[packet_id] : -1;
  endfunction

  // noise in the ignored bits of every lane and in the lanes past e
  function automatic logic [WORD_W-1:0] disguise_beat(logic [WORD_W-1:0] beat, int beat_index,
                                                      int e);
    logic [WORD_W-1:0] noise = random_word();
    logic [WORD_W-1:0] result = beat;
    for (int lane = 0; lane < LANES; lane++) begin
      if (LANES * beat_index + lane >= e) result[8*lane+:8] = noise[8*lane+:8];
      else result[8*lane+6+:2] = noise[8*lane+6+:2];
    end
    return result;
  endfunction

  initial
    forever begin
      @(negedge i_clk);
      tready_s = i_tready;
    end

  // drives the port for the whole simulation
  task automatic run();
    logic [WORD_W-1:0] packet[$];
    int start_generation;
    int e;
    o_tvalid = 1'b0;
    o_tdata = '0;
    o_tlast = 1'b0;
    busy = 1'b0;
    id = -1;
    beats_sent = 0;
    beats_total = 0;
    forever begin
      while (id_queue.size() == 0) @(posedge i_clk);
      id = id_queue.pop_front();
      e = e_queue.pop_front();
      beats_total = length_queue.pop_front();
      packet.delete();
      repeat (beats_total) packet.push_back(beat_queue.pop_front());
      start_generation = generation;
      busy = 1'b1;
      beats_sent = 0;
      if (vary_gaps) gap_percent = percent_pick();

      for (int beat = 0; beat < beats_total; beat++) begin
        while (chance(
            gap_percent
        ) && start_generation == generation) begin
          o_tvalid <= 1'b0;
          o_tdata  <= random_word();
          o_tlast  <= 1'($urandom_range(1));
          @(posedge i_clk);
        end
        if (start_generation != generation) break;

        o_tvalid <= 1'b1;
        o_tdata  <= disguise_beat(packet[beat], beat, e);
        o_tlast  <= (beat == beats_total - 1);
        do @(posedge i_clk); while (!tready_s && start_generation == generation);
        if (start_generation != generation) break;

        if (beat == 0) first_beat[id] = i_cycle;
        beats_sent = beat + 1;
      end

      if (id_queue.size() == 0 || start_generation != generation) begin
        o_tvalid <= 1'b0;
        o_tlast  <= 1'b0;
      end
      if (start_generation == generation) last_beat[id] = i_cycle;
      busy = 1'b0;
      id   = -1;
    end
  endtask

endmodule
