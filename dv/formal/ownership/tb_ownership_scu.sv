module tb_ownership_scu
  import sop_pkg::*;
();

  localparam int CYCLES = 300000;
  localparam int PSUM_LEVELS = N_LOG_MAX - 1;
  localparam int PARITY_BITS = 24;

  logic clk;
  logic rst_n;

  logic dec_start;
  logic [N_LOG_W-1:0] dec_n_log;
  // channel reads return random data, so the read port is left open
  /* verilator lint_off UNUSEDSIGNAL */
  logic chan_rd_en;
  logic [BUF_W-1:0] chan_rd_buf;
  logic [CHAN_ADDR_W-1:0] chan_rd_addr;
  llr_vec_t leaf_llr;
  result_status_e dec_status;
  logic [METRIC_W-1:0] dec_metric;
  logic [K_MAX-1:0] dec_payload;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WORD_W-1:0] chan_lo;
  logic [WORD_W-1:0] chan_hi;
  logic leaf_type_valid;
  leaf_type_t next_type;
  logic leaf_type_pop;
  row_ptr_t row_ptr;
  logic ptr_set_valid;
  logic [N_LOG_W-1:0] ptr_set_level;
  logic [L-1:0] live;
  logic leaf_valid;
  leaf_type_t leaf_type;
  logic surv_valid;
  slot_vec_t surv_parent;
  logic [L-1:0] surv_bit;
  logic tree_done;
  logic outcome_valid;
  logic dec_done;

  sop_scu u_scu (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_dec_start      (dec_start),
      .i_dec_buf        ('0),
      .i_dec_n_log      (dec_n_log),
      .i_abort          (1'b0),
      .o_chan_rd_en     (chan_rd_en),
      .o_chan_rd_buf    (chan_rd_buf),
      .o_chan_rd_addr   (chan_rd_addr),
      .i_chan_rd_data_lo(chan_lo),
      .i_chan_rd_data_hi(chan_hi),
      .i_leaf_type_valid(leaf_type_valid),
      .i_leaf_type      (next_type),
      .o_leaf_type_pop  (leaf_type_pop),
      .i_row_ptr        (row_ptr),
      .o_ptr_set_valid  (ptr_set_valid),
      .o_ptr_set_level  (ptr_set_level),
      .i_live           (live),
      .o_leaf_valid     (leaf_valid),
      .o_leaf_llr       (leaf_llr),
      .o_leaf_type      (leaf_type),
      .i_surv_valid     (surv_valid),
      .i_surv_bit       (surv_bit),
      .o_tree_done      (tree_done)
  );

  sop_pathmem u_pathmem (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_dec_start     (dec_start),
      .i_dec_k         (K_W'(K_MAX)),
      .i_ptr_set_valid (ptr_set_valid),
      .i_ptr_set_level (ptr_set_level),
      .o_row_ptr       (row_ptr),
      .i_leaf_valid    (leaf_valid),
      .i_leaf_type     (leaf_type),
      .i_surv_valid    (surv_valid),
      .i_surv_parent   (surv_parent),
      .i_surv_bit      (surv_bit),
      .i_outcome_valid (outcome_valid),
      .i_outcome_status(ST_FAIL),
      .i_outcome_slot  ('0),
      .i_outcome_metric('0),
      .o_dec_done      (dec_done),
      .o_dec_status    (dec_status),
      .o_dec_metric    (dec_metric),
      .o_dec_payload   (dec_payload)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // decode control, list and leaf-type stream
  typedef enum {
    IDLE,
    TREE,
    OUTCOME,
    DONE
  } tb_state_e;

  tb_state_e state;
  int payloads;
  int surv_wait;
  logic crc_kill;
  int decodes[N_LOG_MAX+1];
  int shared_reads;
  int errors;

  function automatic leaf_type_t random_type(int payload_count);
    leaf_type_t value;
    int kind;
    kind = $urandom % 4;
    value.index = '0;
    if (kind >= 2 && payload_count < K_MAX) begin
      value.kind  = LEAF_PAYLOAD;
      value.index = KC_W'(payload_count);
    end else if (kind == 1) begin
      value.kind  = LEAF_CRC;
      value.index = KC_W'($urandom % PARITY_BITS);
    end else begin
      value.kind = LEAF_FROZEN;
    end
    return value;
  endfunction

  function automatic int random_live_slot(logic [L-1:0] mask);
    int slot;
    slot = $urandom % L;
    while (!mask[slot]) begin
      slot = (slot + 1) % L;
    end
    return slot;
  endfunction

  always @(negedge clk) begin
    chan_lo <= {$urandom, $urandom};
    chan_hi <= {$urandom, $urandom};
  end

  always @(posedge clk) begin
    logic [L-1:0] new_live;
    leaf_type_t fresh;
    if (!rst_n) begin
      state <= IDLE;
      dec_start <= 1'b0;
      dec_n_log <= N_LOG_W'(N_LOG_MIN);
      live <= L'(1);
      surv_valid <= 1'b0;
      surv_wait <= 0;
      crc_kill <= 1'b0;
      outcome_valid <= 1'b0;
      leaf_type_valid <= 1'b0;
      payloads <= 0;
    end else begin
      dec_start <= 1'b0;
      surv_valid <= 1'b0;
      outcome_valid <= 1'b0;
      crc_kill <= 1'b0;

      unique case (state)
        IDLE: begin
          if (($urandom % 4) == 0) begin
            dec_start <= 1'b1;
            dec_n_log <= N_LOG_W'(N_LOG_MIN + $urandom % (N_LOG_MAX - N_LOG_MIN + 1));
            live <= L'(1);
            fresh = random_type(0);
            next_type <= fresh;
            payloads <= (fresh.kind == LEAF_PAYLOAD) ? 1 : 0;
            leaf_type_valid <= 1'b1;
            state <= TREE;
          end
        end
        TREE: begin
          if (leaf_type_pop) begin
            fresh = random_type(payloads);
            next_type <= fresh;
            if (fresh.kind == LEAF_PAYLOAD) begin
              payloads <= payloads + 1;
            end
          end
          if (leaf_valid && leaf_type.kind == LEAF_PAYLOAD) begin
            surv_wait <= 1 + $urandom % 2;
          end
          if (leaf_valid && leaf_type.kind == LEAF_CRC) begin
            crc_kill <= 1'b1;
          end
          if (crc_kill) begin
            new_live = live & L'($urandom);
            live <= (new_live == '0) ? live : new_live;
          end
          if (surv_wait == 1) begin
            surv_valid <= 1'b1;
            new_live = L'($urandom) | L'(1);
            for (int s = 0; s < L; s++) begin
              surv_parent[s] <= SLOT_W'(random_live_slot(live));
            end
            surv_bit <= L'($urandom);
            live <= new_live;
          end
          if (surv_wait > 0) begin
            surv_wait <= surv_wait - 1;
          end
          if (tree_done) begin
            decodes[dec_n_log] <= decodes[dec_n_log] + 1;
            leaf_type_valid <= 1'b0;
            outcome_valid <= 1'b1;
            state <= OUTCOME;
          end
        end
        OUTCOME: begin
          if (dec_done) begin
            state <= DONE;
          end
        end
        default: state <= IDLE;
      endcase
    end
  end

  // ghost versions of an eager copy, compared with what the row pointers select
  int version;
  int llr_row[L][N_LOG_MAX];
  int llr_path[L][N_LOG_MAX];
  int psum_row[L][PSUM_LEVELS];
  int psum_path[L][PSUM_LEVELS];
  logic [N_LOG_MAX-1:0] llr_def;
  logic [PSUM_LEVELS-1:0] psum_valid;

  // the ghost arrays are updated in place, in order, within one edge
  /* verilator lint_off BLKSEQ */
  int last_write;
  int last_write_word;

  always @(posedge clk) begin
    int level;
    int dest;
    int copy_llr [L][  N_LOG_MAX];
    int copy_psum[L][PSUM_LEVELS];
    if (!rst_n) begin
      version = 0;
      last_write = -1;
      last_write_word = 0;
      llr_def = '0;
      psum_valid = '0;
    end else begin
      if (dec_start) begin
        llr_def = '0;
        psum_valid = '0;
      end

      if (u_scu.cmp_valid_r) begin
        level = int'(u_scu.cmp_level_r);
        dest  = level - 1;

        // a bank is read at issue, which is the compute cycle of the op before
        if (level != int'(dec_n_log) && level == last_write &&
            int'(u_scu.cmp_word_r) == last_write_word) begin
          $display("%0t: llr level %0d word %0d read at the edge that writes it", $time, level,
                   last_write_word);
          errors++;
        end

        if (level != int'(dec_n_log)) begin
          for (int b = 0; b < L; b++) begin
            if (live[b] && (!llr_def[level] ||
                llr_row[row_ptr[b][level]][level] != llr_path[b][level])) begin
              $display("%0t: slot %0d reads llr level %0d of row %0d, another path's data", $time,
                       b, level, row_ptr[b][level]);
              errors++;
            end
            if (live[b] && row_ptr[b][level] != SLOT_W'(b)) begin
              shared_reads++;
            end
          end
        end
        if (u_scu.cmp_g_op_r) begin
          for (int j = 0; j < dest && j < PSUM_LEVELS; j++) begin
            for (int b = 0; b < L; b++) begin
              if (live[b] && (!psum_valid[j] ||
                  psum_row[row_ptr[b][j]][j] != psum_path[b][j])) begin
                $display(
                    "%0t: slot %0d reads partial-sum level %0d of row %0d, another path's data",
                    $time, b, j, row_ptr[b][j]);
                errors++;
              end
            end
          end
        end

        if (u_scu.cmp_word_r == '0) begin
          llr_def[dest] = 1'b1;
          for (int l = 0; l < L; l++) begin
            llr_row[l][dest]  = version;
            llr_path[l][dest] = version;
            version++;
          end
          if (dest < PSUM_LEVELS) begin
            psum_valid[dest] = u_scu.cmp_g_op_r;
            for (int l = 0; l < L; l++) begin
              psum_row[l][dest]  = version;
              psum_path[l][dest] = version;
              version++;
            end
          end
        end else begin
          for (int b = 0; b < L; b++) begin
            if (live[b] && row_ptr[b][dest] != SLOT_W'(b)) begin
              $display("%0t: slot %0d writes level %0d while slot %0d points at it", $time,
                       row_ptr[b][dest], dest, b);
              errors++;
            end
          end
        end
      end

      last_write = u_scu.cmp_valid_r ? int'(u_scu.cmp_level_r) - 1 : -1;
      last_write_word = 0;
      if (last_write >= 4) begin
        last_write_word = int'(u_scu.cmp_word_r) % (1 << (last_write - 4));
      end

      if (surv_valid) begin
        copy_llr  = llr_path;
        copy_psum = psum_path;
        for (int s = 0; s < L; s++) begin
          llr_path[s]  = copy_llr[surv_parent[s]];
          psum_path[s] = copy_psum[surv_parent[s]];
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  initial begin
    int total;
    errors = 0;
    shared_reads = 0;
    for (int n = 0; n <= N_LOG_MAX; n++) begin
      decodes[n] = 0;
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    total = 0;
    for (int n = N_LOG_MIN; n <= N_LOG_MAX; n++) begin
      $display("N = %0d: %0d decodes", 1 << n, decodes[n]);
      total += (decodes[n] > 0) ? 1 : 0;
    end
    $display("%0d cycles, %0d shared llr reads, %0d errors", CYCLES, shared_reads, errors);
    if (errors != 0 || shared_reads == 0 || total != N_LOG_MAX - N_LOG_MIN + 1) begin
      $display("FAIL");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
