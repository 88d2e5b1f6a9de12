module sop_tb_job_source
  import sop_pkg::*;
  import sop_tb_pkg::*;
(
    input  logic                i_clk,
    input  longint              i_cycle,
    output logic                o_tvalid,
    input  logic                i_tready,
    output logic   [WORD_W-1:0] o_tdata
);

  // knobs
  int gap_percent = 0;

  // descriptor on the port
  bit busy;
  int wait_cycles;

  int id_queue[$];
  logic [WORD_W-1:0] descriptor_queue[$];
  longint accepted[int];
  int generation = 0;
  logic tready_s;

  function automatic void push(int id, logic [WORD_W-1:0] descriptor);
    id_queue.push_back(id);
    descriptor_queue.push_back(descriptor);
  endfunction

  // drops the queue and abandons the descriptor on the port
  function automatic void flush();
    generation++;
    id_queue.delete();
    descriptor_queue.delete();
  endfunction

  function automatic int pending();
    return id_queue.size();
  endfunction

  function automatic longint accept_cycle(int id);
    return accepted.exists(id) ? accepted[id] : -1;
  endfunction

  initial
    forever begin
      @(negedge i_clk);
      tready_s = i_tready;
    end

  // drives the port for the whole simulation
  task automatic run();
    int id;
    logic [WORD_W-1:0] descriptor;
    int start_generation;
    o_tvalid = 1'b0;
    o_tdata = '0;
    busy = 1'b0;
    wait_cycles = 0;
    forever begin
      while (id_queue.size() == 0) @(posedge i_clk);
      id = id_queue.pop_front();
      descriptor = descriptor_queue.pop_front();
      start_generation = generation;
      busy = 1'b1;

      if (chance(gap_percent)) begin
        o_tvalid <= 1'b0;
        repeat ($urandom_range(1, 4)) @(posedge i_clk);
      end

      o_tvalid <= 1'b1;
      o_tdata  <= descriptor;
      wait_cycles = 0;
      do begin
        @(posedge i_clk);
        if (!tready_s) wait_cycles++;
      end while (!tready_s && start_generation == generation);

      // Drop valid only when no descriptor follows at once. With two nonblocking
      // assignments to one signal in a time step, Verilator kept the first.
      if (id_queue.size() == 0 || start_generation != generation) begin
        o_tvalid <= 1'b0;
        o_tdata  <= random_word();
      end
      wait_cycles = 0;
      if (start_generation == generation) accepted[id] = i_cycle;
      busy = 1'b0;
    end
  endtask

endmodule
