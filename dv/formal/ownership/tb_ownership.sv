module tb_ownership
  import sop_pkg::*;
();

  localparam int CYCLES = 200000;
  localparam int N_LOG = 5;
  localparam int LEAVES = 1 << N_LOG;

  logic clk;
  logic rst_n;
  logic start;
  logic stall;
  logic abort;
  leaf_kind_e leaf_kind;
  logic [L-1:0] kill;
  logic surv_go;
  slot_vec_t surv_parent;
  logic [L-1:0] surv_live;
  logic [L-1:0] surv_bit;
  logic llr_watch;
  logic [SLOT_W-1:0] llr_watch_slot;
  logic psum_watch;
  logic [SLOT_W-1:0] psum_watch_slot;

  int full_decodes;
  int llr_shared;
  int psum_shared;

  ownership_formal dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_start          (start),
      .i_stall          (stall),
      .i_abort          (abort),
      .i_leaf_kind      (leaf_kind),
      .i_kill           (kill),
      .i_surv_go        (surv_go),
      .i_surv_parent    (surv_parent),
      .i_surv_live      (surv_live),
      .i_surv_bit       (surv_bit),
      .i_llr_watch      (llr_watch),
      .i_llr_watch_slot (llr_watch_slot),
      .i_psum_watch     (psum_watch),
      .i_psum_watch_slot(psum_watch_slot)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // new stimulus after every rising edge
  always @(negedge clk) begin
    int kind;
    kind = $urandom % 4;
    start <= ($urandom % 2) == 0;
    stall <= ($urandom % 8) == 0;
    abort <= ($urandom % 4000) == 0;
    unique case (kind)
      0: leaf_kind <= LEAF_FROZEN;
      1: leaf_kind <= LEAF_CRC;
      default: leaf_kind <= LEAF_PAYLOAD;
    endcase
    for (int s = 0; s < L; s++) begin
      kill[s] <= ($urandom % 6) == 0;
      surv_parent[s] <= SLOT_W'($urandom);
      surv_live[s] <= ($urandom % 4) != 0;
    end
    surv_bit <= L'($urandom);
    surv_go <= ($urandom % 2) == 0;
    llr_watch <= ($urandom % 2) == 0;
    llr_watch_slot <= SLOT_W'($urandom);
    psum_watch <= ($urandom % 2) == 0;
    psum_watch_slot <= SLOT_W'($urandom);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      full_decodes <= 0;
      llr_shared   <= 0;
      psum_shared  <= 0;
    end else begin
      if (dut.phase_r == dut.PH_OUTCOME && dut.leaf_r == (N_LOG + 1)'(LEAVES)) begin
        full_decodes <= full_decodes + 1;
      end
      if (dut.llr_shared_read) begin
        llr_shared <= llr_shared + 1;
      end
      if (dut.psum_shared_read) begin
        psum_shared <= psum_shared + 1;
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("%0d cycles, %0d full decodes, %0d shared llr reads, %0d shared partial-sum reads",
             CYCLES, full_decodes, llr_shared, psum_shared);
    if (full_decodes == 0 || llr_shared == 0 || psum_shared == 0) begin
      $display("FAIL: stimulus did not reach a full decode and shared reads");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
