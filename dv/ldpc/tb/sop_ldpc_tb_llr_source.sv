module sop_ldpc_tb_llr_source
  import sop_ldpc_tb_pkg::*;
(
    input  logic                i_clk,
    input  longint              i_cycle,
    output logic                o_tvalid,
    input  logic                i_tready,
    output logic   [DATA_W-1:0] o_tdata,
    output logic                o_tlast
);

  localparam int LANES = DATA_W / 8;

  // knobs
  int gap_percent = 0;
  bit vary_gaps = 1'b0;
  longint start_cycle = 0;

  // packet on the port
  bit busy;
  int id;
  int beats_sent;
  int beats_total;
  int wait_cycles;

  typedef struct {
    int  id;
    int  e;
    int  beats;
    byte values[$];
  } packet_t;

  packet_t packet_queue[$];
  longint first_beat[int];
  longint last_beat[int];
  int generation = 0;
  logic tready_s;

  // TLAST goes on beat `beats` - 1, so a count other than ceil(e/8) ends the
  // packet early or late
  function automatic void push(int packet_id, int e, int beats, const ref byte values[$],
                               input int first, input int count);
    packet_t packet;
    packet.id = packet_id;
    packet.e = e;
    packet.beats = beats;
    for (int i = first; i < first + count; i++) packet.values.push_back(values[i]);
    packet_queue.push_back(packet);
  endfunction

  // Abandons the packet on the port and drops TVALID at once, because the
  // port must not offer a beat while the block is in reset.
  function automatic void flush();
    generation++;
    packet_queue.delete();
    o_tvalid = 1'b0;
    o_tlast  = 1'b0;
  endfunction

  function automatic int pending();
    return packet_queue.size();
  endfunction

  function automatic longint first_beat_cycle(int packet_id);
    return first_beat.exists(packet_id) ? first_beat[packet_id] : -1;
  endfunction

  function automatic longint last_beat_cycle(int packet_id);
    return last_beat.exists(packet_id) ? last_beat[packet_id] : -1;
  endfunction

  // noise in bits [7:6] of every lane, in the lanes past e and in the beats past the values
  function automatic logic [DATA_W-1:0] make_beat(const ref packet_t packet, input int beat);
    logic [DATA_W-1:0] noise = random_word();
    logic [DATA_W-1:0] result = noise;
    for (int lane = 0; lane < LANES; lane++) begin
      int t = LANES * beat + lane;
      if (t < packet.e && t < packet.values.size()) result[8*lane+:6] = packet.values[t][5:0];
    end
    return result;
  endfunction

  initial
    forever begin
      @(negedge i_clk);
      tready_s = i_tready;
    end

  task automatic run();
    packet_t packet;
    int start_generation;
    o_tvalid = 1'b0;
    o_tdata = '0;
    o_tlast = 1'b0;
    busy = 1'b0;
    id = -1;
    beats_sent = 0;
    beats_total = 0;
    wait_cycles = 0;
    forever begin
      while (packet_queue.size() == 0 || i_cycle < start_cycle) @(posedge i_clk);
      packet = packet_queue.pop_front();
      id = packet.id;
      beats_total = packet.beats;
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
        o_tdata  <= make_beat(packet, beat);
        o_tlast  <= (beat == beats_total - 1);
        wait_cycles = 0;
        do begin
          @(posedge i_clk);
          if (!tready_s) wait_cycles++;
        end while (!tready_s && start_generation == generation);
        if (start_generation != generation) break;

        if (beat == 0) first_beat[id] = i_cycle;
        beats_sent = beat + 1;
      end

      if (packet_queue.size() == 0 || start_generation != generation) begin
        o_tvalid <= 1'b0;
        o_tlast  <= 1'b0;
      end
      if (start_generation == generation) last_beat[id] = i_cycle;
      wait_cycles = 0;
      busy = 1'b0;
      id = -1;
    end
  endtask

endmodule
