package sop_cfe_tb_pkg;
  import sop_cfe_pkg::*;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // register fields
  localparam int CTRL_CNT_CLEAR = 0;
  localparam int CTRL_TWO_ANT = 1;
  localparam logic [AXIL_DATA_W-1:0] CTRL_RESET = 32'h0000_0002;
  localparam logic [AXIL_DATA_W-1:0] GAIN_RESET_VALUE = 32'h0000_1800;
  localparam int IRQ_DONE = 0;
  localparam int ERR_CAPTURE_VALID = 31;
  localparam logic [AXIL_DATA_W-1:0] STATUS_IDLE_MASK = 32'h0003_707F;
  localparam int STATUS_JOBOUT_LSB = 15;
  localparam int STATUS_CAND_LSB = 2;

  // cycle bound and performance targets
  localparam int CYCLE_BOUND = 18 * (54 * AL_MAX + 64) + 256;
  localparam int F1_TARGET = 32000;
  localparam int F1_CANDIDATES = 32;
  localparam int F2_TARGET = 3520;
  localparam int F2_CANDIDATES = 44;
  localparam int F3_TARGET = 1100;
  localparam int F4_TARGET = 200;
  localparam int F5_SETUP_TARGET = 200;

  // mapping kinds counted by the coverage lines
  localparam int MAP_KINDS = 5;
  localparam string MAP_KIND_NAME[MAP_KINDS] = '{
      "non-interleaved",
      "interleaved L=2",
      "interleaved L=3",
      "interleaved L=6",
      "CORESET 0 DMRS"
  };

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int percent_pick();
    int choice = $urandom_range(3);
    return (choice == 0) ? 0 : (choice == 1) ? 10 : (choice == 2) ? 30 : 60;
  endfunction

  function automatic logic [WORD_W-1:0] random_word();
    return {$urandom, $urandom};
  endfunction

  // field helpers take whole words
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int jobout_e(logic [WORD_W-1:0] descriptor);
    return int'(descriptor[OUT_E_LSB+:E_W]);
  endfunction

  function automatic int coreset_duration(logic [WORD_W-1:0] beat0);
    return int'(beat0[DURATION_LSB+:DURATION_W]);
  endfunction

  function automatic int coreset_groups(logic [WORD_W-1:0] beat0);
    return $countones(beat0[BITMAP_LSB+:GROUPS]);
  endfunction

  function automatic int coreset_beats(logic [WORD_W-1:0] beat0);
    return SUBCARRIERS * GROUP_RBS * coreset_groups(beat0) * coreset_duration(beat0);
  endfunction

  function automatic int map_kind(logic [WORD_W-1:0] beat0, logic [WORD_W-1:0] beat1);
    if (!beat0[INTERLEAVED_BIT]) return 0;
    case (beat1[BUNDLE_LSB+:3])
      3'd2: return 1;
      3'd3: return 2;
      default: return 3;
    endcase
  endfunction

  // reserved bits may carry anything
  function automatic logic [WORD_W-1:0] reserved_mask(bit coreset, int beat);
    if (coreset && beat == 0) return 64'hC000_0000_0000_000E;
    if (coreset) return 64'hFFFF_F000_0000_8000;
    if (beat == 0) return 64'h0000_0000_0000_E000;
    return 64'hFFFF_FFFF_0000_FF00;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam string REGS_NEEDED[12] = '{
      "CTRL",
      "GAIN",
      "CNT_CORESETS",
      "CNT_CANDIDATES",
      "CNT_ERR_1",
      "CNT_ERR_2",
      "CNT_ERR_3",
      "CNT_ERR_4",
      "CNT_ERR_5",
      "CNT_ERR_6",
      "IRQ_STATUS",
      "ERR_CAPTURE"
  };

  // one vector folder of the reference model
  /* verilator lint_off DECLFILENAME */
  class vector_set;
    string folder;
    logic [WORD_W-1:0] job[$];
    logic [WORD_W-1:0] re[$];
    logic re_last[$];
    logic [WORD_W-1:0] jobout[$];
    logic [WORD_W-1:0] llr[$];
    logic llr_last[$];
    longint regs[string];
    string results[$];
    int info_candidates;

    // job stream parsed into descriptors
    bit job_coreset[$];
    int job_item[$];
    int coreset_first_beat[$];
    int coreset_packet_beats[$];
    int cand_first_beat[$];
    int cand_coreset[$];
    int cand_packet[$];
    int packet_first[$];
    int packet_beats[$];
    int re_packet_first[$];
    int re_packet_beats[$];

    string error;

    function new(string path);
      folder = path;
      info_candidates = -1;
      error = "";
    endfunction

    function automatic bit next_line(int fd, output string line, inout int line_number);
      string token;
      while ($fgets(
          line, fd
      ) > 0) begin
        line_number++;
        if ($sscanf(line, "%s", token) != 1) continue;
        if (token.getc(0) == "#") continue;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function automatic bit fail(string message);
      if (error == "") error = message;
      return 1'b0;
    endfunction

    function automatic bit read_words(string name, ref logic [WORD_W-1:0] words[$],
                                      ref logic lasts[$], input bit with_last);
      string path = {folder, "/", name};
      int fd = $fopen(path, "r");
      int line_number = 0;
      string line;
      logic [WORD_W-1:0] word;
      int last;
      if (fd == 0) return fail($sformatf("cannot open %s", path));
      while (next_line(
          fd, line, line_number
      )) begin
        if (with_last) begin
          if ($sscanf(line, "%d %h", last, word) != 2 || last < 0 || last > 1) begin
            $fclose(fd);
            return fail($sformatf("%s:%0d: cannot parse '%s'", path, line_number, line));
          end
          lasts.push_back(1'(last));
        end else if ($sscanf(line, "%h", word) != 1) begin
          $fclose(fd);
          return fail($sformatf("%s:%0d: cannot parse '%s'", path, line_number, line));
        end
        words.push_back(word);
      end
      $fclose(fd);
      return 1'b1;
    endfunction

    function automatic bit read_regs();
      string path = {folder, "/regs.txt"};
      int fd = $fopen(path, "r");
      int line_number = 0;
      string line;
      string name;
      string value;
      longint number;
      if (fd == 0) return fail($sformatf("cannot open %s", path));
      while (next_line(
          fd, line, line_number
      )) begin
        if ($sscanf(line, "%s %s", name, value) != 2) begin
          $fclose(fd);
          return fail($sformatf("%s:%0d: cannot parse '%s'", path, line_number, line));
        end
        if (name inside {"CTRL", "GAIN", "IRQ_STATUS", "ERR_CAPTURE"}) begin
          void'($sscanf(value, "%h", number));
        end else if (name inside {"CNT_CORESETS", "CNT_CANDIDATES", "CNT_ERR_1", "CNT_ERR_2",
                                  "CNT_ERR_3", "CNT_ERR_4", "CNT_ERR_5", "CNT_ERR_6"}) begin
          void'($sscanf(value, "%d", number));
        end else begin
          $fclose(fd);
          return fail($sformatf("%s:%0d: unknown register '%s'", path, line_number, name));
        end
        regs[name] = number;
      end
      $fclose(fd);
      foreach (REGS_NEEDED[i]) begin
        if (!regs.exists(REGS_NEEDED[i]))
          return fail($sformatf("%s has no %s", path, REGS_NEEDED[i]));
      end
      return 1'b1;
    endfunction

    function automatic bit read_info();
      string path = {folder, "/info.txt"};
      int fd = $fopen(path, "r");
      int line_number = 0;
      string line;
      int count;
      if (fd == 0) return fail($sformatf("cannot open %s", path));
      while (next_line(
          fd, line, line_number
      )) begin
        if ($sscanf(line, "candidates %d", count) == 1) info_candidates = count;
      end
      $fclose(fd);
      if (info_candidates < 0) begin
        return fail($sformatf("%s has no candidates line in %0d lines", path, line_number));
      end
      return 1'b1;
    endfunction

    function automatic bit read_results();
      string path = {folder, "/results.txt"};
      int fd = $fopen(path, "r");
      int line_number = 0;
      string line;
      if (fd == 0) return fail($sformatf("cannot open %s", path));
      while (next_line(fd, line, line_number)) results.push_back(line);
      $fclose(fd);
      if (results.size() != line_number || results.size() == 0) begin
        return fail($sformatf("%s holds no result", path));
      end
      return 1'b1;
    endfunction

    // splits the streams into descriptors and packets and binds each candidate
    function automatic bit parse();
      int beat = 0;
      int current = -1;
      int first = 0;
      while (beat < job.size()) begin
        if (beat + 1 >= job.size()) return fail("job_in.txt ends inside a descriptor");
        if (job[beat][KIND_BIT]) begin
          current = coreset_first_beat.size();
          coreset_first_beat.push_back(beat);
          coreset_packet_beats.push_back(coreset_beats(job[beat]));
          job_coreset.push_back(1'b1);
          job_coreset.push_back(1'b1);
          job_item.push_back(current);
          job_item.push_back(current);
        end else begin
          job_coreset.push_back(1'b0);
          job_coreset.push_back(1'b0);
          job_item.push_back(cand_first_beat.size());
          job_item.push_back(cand_first_beat.size());
          cand_first_beat.push_back(beat);
          cand_coreset.push_back(current);
        end
        beat += 2;
      end

      for (int i = 0; i < re.size(); i++) begin
        if (re_last[i]) begin
          re_packet_first.push_back(first);
          re_packet_beats.push_back(i + 1 - first);
          first = i + 1;
        end
      end
      if (first != re.size()) return fail("re_in.txt ends inside a packet");
      if (re_packet_first.size() != coreset_first_beat.size()) begin
        return fail(
            $sformatf(
                "%0d RE packets for %0d CORESET descriptors",
                re_packet_first.size(),
                coreset_first_beat.size())
        );
      end

      first = 0;
      for (int i = 0; i < llr.size(); i++) begin
        if (llr_last[i]) begin
          packet_first.push_back(first);
          packet_beats.push_back(i + 1 - first);
          first = i + 1;
        end
      end
      if (first != llr.size()) return fail("llr_out.txt ends inside a packet");

      if (jobout.size() != cand_first_beat.size()) begin
        return fail(
            $sformatf(
                "%0d job-out descriptors for %0d candidates", jobout.size(), cand_first_beat.size())
        );
      end
      first = 0;
      foreach (jobout[i]) begin
        if (jobout_e(jobout[i]) == 0) begin
          cand_packet.push_back(-1);
        end else begin
          if (first >= packet_first.size()) return fail("llr_out.txt has too few packets");
          if (packet_beats[first] != (jobout_e(jobout[i]) + LANES - 1) / LANES) begin
            return fail(
                $sformatf(
                    "packet %0d has %0d beats for E = %0d",
                    first,
                    packet_beats[first],
                    jobout_e(
                        jobout[i]
                    ))
            );
          end
          cand_packet.push_back(first);
          first++;
        end
      end
      if (first != packet_first.size()) return fail("llr_out.txt has more packets than candidates");
      return 1'b1;
    endfunction

    function automatic bit read(bit with_results);
      logic unused[$];
      if (!read_words("job_in.txt", job, unused, 1'b0)) return 1'b0;
      if (!read_words("re_in.txt", re, re_last, 1'b1)) return 1'b0;
      if (!read_words("job_out.txt", jobout, unused, 1'b0)) return 1'b0;
      if (!read_words("llr_out.txt", llr, llr_last, 1'b1)) return 1'b0;
      if (!read_regs()) return 1'b0;
      if (!read_info()) return 1'b0;
      if (with_results && !read_results()) return 1'b0;
      if (job.size() == 0) return fail("job_in.txt is empty");
      if (!parse()) return 1'b0;
      if (cand_first_beat.size() == 0) return fail("the vectors hold no candidate");
      if (info_candidates != cand_first_beat.size()) begin
        return fail(
            $sformatf(
                "info.txt gives %0d candidates, job_in.txt holds %0d",
                info_candidates,
                cand_first_beat.size())
        );
      end
      return 1'b1;
    endfunction

    function automatic int candidates();
      return cand_first_beat.size();
    endfunction

    function automatic int cand_al(int index);
      return jobout_e(jobout[index]) / E_PER_CCE;
    endfunction

    function automatic bit two_antennas();
      return regs["CTRL"][CTRL_TWO_ANT];
    endfunction

    // one CORESET with its candidates, to run alone. only CTRL and GAIN are
    // carried over, because the expected counters belong to the whole set
    function automatic vector_set coreset_part(int coreset);
      vector_set part = new($sformatf("%s, CORESET %0d", folder, coreset));
      int first = coreset_first_beat[coreset];
      part.job.push_back(job[first]);
      part.job.push_back(job[first+1]);
      for (int beat = 0; beat < re_packet_beats[coreset]; beat++) begin
        part.re.push_back(re[re_packet_first[coreset]+beat]);
        part.re_last.push_back(re_last[re_packet_first[coreset]+beat]);
      end

      for (int i = 0; i < candidates(); i++) begin
        int packet = cand_packet[i];
        if (cand_coreset[i] != coreset) continue;
        part.job.push_back(job[cand_first_beat[i]]);
        part.job.push_back(job[cand_first_beat[i]+1]);
        part.jobout.push_back(jobout[i]);
        if (packet < 0) continue;
        for (int beat = 0; beat < packet_beats[packet]; beat++) begin
          part.llr.push_back(llr[packet_first[packet]+beat]);
          part.llr_last.push_back(llr_last[packet_first[packet]+beat]);
        end
      end

      part.regs["CTRL"] = regs["CTRL"];
      part.regs["GAIN"] = regs["GAIN"];
      part.info_candidates = part.jobout.size();
      void'(part.parse());
      return part;
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
