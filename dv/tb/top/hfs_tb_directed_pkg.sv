// ----------------------------------------------------------------------------
// hfs_tb_directed_pkg.sv : directed tests of control, errors and reset
// ----------------------------------------------------------------------------

package hfs_tb_directed_pkg;

  import hfs_pkg::*;
  import hfs_model_dpi_pkg::*;
  import hfs_tb_pkg::*;

  // ==========================================================================
  // Expected records
  // ==========================================================================

  // ANY_DECODED accepts FOUND or NOT_FOUND, and an entry of -1 accepts any.
  localparam int ANY_DECODED = -1;
  localparam int ST_FOUND = 0;
  localparam int ST_NOT_FOUND = 1;
  localparam int ST_SKIPPED = 2;
  localparam int ST_INVALID = 3;

  typedef struct packed {
    int index;
    int status;
    int first;
    int entry;
  } record_expect_t;

  typedef record_expect_t record_list_t[$];
  typedef int int_list_t[$];
  typedef logic [63:0] beat_list_t[$];

  function automatic record_expect_t rec(int index, int status, int first, int entry = -1);
    record_expect_t item;
    item.index  = index;
    item.status = status;
    item.first  = first;
    item.entry  = entry;
    return item;
  endfunction

  function automatic string expect_text(record_expect_t item);
    string status = item.status == ANY_DECODED ? "decoded" : status_name(2'(item.status));
    return $sformatf(
        "index %0d %s first %0d entry %0d", item.index, status, item.first, item.entry
    );
  endfunction

  // Descriptor validity from the stored fields
  function automatic bit desc_valid(int word, int rnti[RNTI_ENTRIES], int cce_count);
    int first = word & 'h1F;
    int level = (word >> 8) & 'h1F;
    int payload = (word >> 16) & 'hFF;
    int list = (word >> 24) & 'h3;
    bit enabled = 1'b0;
    bit level_ok = level == 1 || level == 2 || level == 4 || level == 8 || level == 16;
    for (int k = 0; k < RNTI_PER_LIST; k++)
    if (((rnti[RNTI_PER_LIST*list+k] >> RNTI_ENABLE_BIT) & 1) != 0) enabled = 1'b1;
    return level_ok && payload >= A_MIN && payload <= A_MAX && first + level <= cce_count
        && payload + CRC_W <= LLRS_PER_CCE * level && enabled;
  endfunction

  function automatic int_list_t rotate(int llr[$], int shift);
    int_list_t result;
    for (int i = 0; i < llr.size(); i++) result.push_back(llr[(i+shift)%llr.size()]);
    return result;
  endfunction

  // ==========================================================================
  // Directed tests
  // ==========================================================================

  class tb_directed extends tb_tests;
    int              scan_counts     [4];
    int              stalls;
    bit              watching;
    bit              first_done;
    longint unsigned first_last_edge;

    function new(tb_env environment);
      super.new(environment);
    endfunction

    task automatic run(string name, string job_path);
      env.apply_pins();
      case (name)
        "desc_rules":   test_desc_rules();
        "pbch_rules":   test_pbch_rules();
        "stream_rules": test_stream_rules();
        "access":       test_access();
        "reset_decode": test_reset_decode();
        "holdoff":      test_holdoff();
        "noise_l8":     test_noise();
        "contention":   test_contention();
        "stream_edges": test_stream_edges();
        "reset_edges":  test_reset_edges();
        default:        super.run(name, job_path);
      endcase
    endtask

    // ------------------------------------------------------------------------
    // Helpers
    // ------------------------------------------------------------------------

    function tb_job library_job(string name);
      tb_job job = env.load_job({env.cases_dir, "/", name, ".job"});
      check(job != null, {name, ".job read by the model"}, 1'b1);
      return job;
    endfunction

    function tb_job compose(string name, tb_job base, int words[$], int list_size, int budget);
      tb_job job = new(name);
      job.list_size = list_size;
      job.budget    = budget;
      job.rnti      = base.rnti;
      job.llr       = base.llr;
      job.desc      = words;
      return job;
    endfunction

    function int small_list(int wanted);
      return env.l_max < wanted ? env.l_max : wanted;
    endfunction

    // Records of the last job against a hand-made or scanned list
    function void expect_records(string what, record_expect_t wanted[$]);
      int    j = env.sink_mark;
      int    n = 0;
      int    bad = 0;
      string detail = "";
      while (j < env.sink.data.size()) begin
        logic [63:0] header = env.sink.data[j];
        int          status = int'(header[7:6]);
        bit          ok = n < wanted.size();
        if (ok) begin
          record_expect_t want = wanted[n];
          ok = int'(header[5:0]) == want.index && int'(header[13:8]) == want.first
              && (want.status == ANY_DECODED ? status <= ST_NOT_FOUND : status == want.status)
              && (want.entry < 0 || int'(header[18:16]) == want.entry);
          if (!ok && bad == 0)
            detail = $sformatf(
                ", record %0d is %s, expected %s", n, header_text(header), expect_text(want)
            );
        end else if (bad == 0) begin
          detail = $sformatf(", extra record %s", header_text(header));
        end
        if (!ok) bad++;
        n++;
        j += record_beats(header);
      end
      if (n != wanted.size()) begin
        bad++;
        detail = {detail, $sformatf(", %0d records for %0d expected", n, wanted.size())};
      end
      check(bad == 0, $sformatf(
            "%s: %0d records in the order, status, first member and entry of the search rules%s",
            what,
            wanted.size(),
            detail
            ));
    endfunction

    // Records of the queue scan, in order, from the queue, RNTI table and stream
    function record_list_t scan_records(tb_job job, int budget);
      record_list_t list;
      int           count = job.desc.size();
      int           cce_count = job.cce_count();
      bit           valid                       [QUEUE_DEPTH];
      bit           decoded                     [QUEUE_DEPTH];
      int           first                       [QUEUE_DEPTH];
      int           issued = 0;
      scan_counts = '{0, 0, 0, 0};
      for (int i = 0; i < count; i++) begin
        valid[i]   = desc_valid(job.desc[i], job.rnti, cce_count);
        decoded[i] = 1'b0;
        first[i]   = i;
        for (int k = i - 1; k >= 0; k--)
        if (valid[i] && valid[k] && ((job.desc[k] ^ job.desc[i]) & int'(DESC_KEY_MASK)) == 0)
          first[i] = k;
      end
      for (int i = 0; i < count; i++) begin
        if (!valid[i]) begin
          list.push_back(rec(i, ST_INVALID, i, 0));
          scan_counts[3]++;
        end else if (first[i] == i) begin
          if (issued < budget) begin
            issued++;
            decoded[i] = 1'b1;
            scan_counts[0]++;
            list.push_back(rec(i, ANY_DECODED, i));
            for (int k = i + 1; k < count; k++)
            if (valid[k] && first[k] == i) begin
              list.push_back(rec(k, ANY_DECODED, i));
              scan_counts[1]++;
            end
          end else begin
            list.push_back(rec(i, ST_SKIPPED, i, 0));
            scan_counts[2]++;
          end
        end else if (!decoded[first[i]]) begin
          list.push_back(rec(i, ST_SKIPPED, i, 0));
          scan_counts[2]++;
        end
      end
      return list;
    endfunction

    task automatic expect_counters(string what, int decoded, int duplicate, int skipped,
                                   int invalid);
      logic [31:0] value[4];
      for (int which = 0; which < 4; which++) env.apb.read_value(counter_addr(which), value[which]);
      check(
          value[0] == 32'(decoded) && value[1] == 32'(duplicate) && value[2] == 32'(skipped)
            && value[3] == 32'(invalid),
          $sformatf(
          "%s: counters %0d %0d %0d %0d, expected decoded %0d duplicate %0d skipped %0d invalid %0d",
          what,
          value[0],
          value[1],
          value[2],
          value[3],
          decoded,
          duplicate,
          skipped,
          invalid
          ));
    endtask

    // A job checked against the model and against the queue scan
    task automatic run_scanned(tb_job job, order_e order);
      record_list_t wanted = scan_records(job, job.budget);
      env.run_job(job, order);
      expect_records(job.name, wanted);
      expect_counters(job.name, scan_counts[0], scan_counts[1], scan_counts[2], scan_counts[3]);
    endtask

    task automatic write_refused(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                                 input logic [3:0] strb, input string what, input bit quiet = 1'b1);
      logic [31:0] rdata;
      bit          err;
      bit          done;
      env.apb.transfer(1'b1, addr, data, strb, rdata, err, done);
      check(done && err && rdata == 0, $sformatf(
            "%s: write 0x%03h = %08h strb %b refused, prdata zero (pslverr %0d prdata %08h)",
            what,
            addr,
            data,
            strb,
            err,
            rdata
            ), quiet);
    endtask

    function bit records_differ(tb_job a, tb_job b);
      int count_a = hfs_model_run(a.handle, env.l_max);
      int count_b = hfs_model_run(b.handle, env.l_max);
      if (count_a != count_b) return 1'b1;
      for (int j = 0; j < count_a; j++)
      if (hfs_model_beat(a.handle, j) != hfs_model_beat(b.handle, j)) return 1'b1;
      return 1'b0;
    endfunction

    // Counts cycles with a beat offered and not taken, while watching
    task automatic count_stalls();
      stalls   = 0;
      watching = 1'b1;
      while (watching) begin
        @(posedge env.vif.clk);
        if (env.vif.rst_n && env.vif.s_axis_tvalid && !env.vif.s_axis_tready) stalls++;
      end
    endtask

    task automatic watch_output(int cycles, output int valid_cycles);
      valid_cycles = 0;
      repeat (cycles) begin
        @(posedge env.vif.clk);
        if (env.vif.m_axis_tvalid) valid_cycles++;
      end
    endtask

    // Program and START a job whose CORESET is already loaded
    task automatic start_loaded(tb_job job, output int beats);
      job.build_model();
      beats = hfs_model_run(job.handle, env.l_max);
      env.configure(job);
      env.sink_mark = env.sink.data.size();
      env.start(job, 1'b0);
      env.take_edge = env.start_edge;
    endtask

    // FOUND records against truth of another job, by a map of indices
    function void check_truth_map(tb_job job, tb_job truth, int map[$]);
      int j = env.sink_mark;
      int found = 0;
      int absent = 0;
      int bad = 0;
      while (j < env.sink.data.size()) begin
        logic [63:0] header = env.sink.data[j];
        int          length = record_beats(header);
        int          index = int'(header[5:0]);
        int          source = index < map.size() ? map[index] : -1;
        int          kind = source < 0 ? 0 : hfs_model_truth_kind(truth.handle, source);
        if (kind == 1) begin
          int entry = RNTI_PER_LIST * int'(header[15:14]) + int'(header[18:16]);
          bit ok = header[7:6] == 2'd0 && j + length <= env.sink.data.size()
              && (job.rnti[entry] & 'hFFFF) == hfs_model_truth_rnti(
              truth.handle, source
          );
          for (int i = 0; ok && i < int'(header[27:20]); i++) begin
            logic [63:0] payload = env.sink.data[j+1+i/64];
            if (int'(payload[i%64]) != hfs_model_truth_bit(truth.handle, source, i)) ok = 1'b0;
          end
          if (!ok) begin
            bad++;
            check(1'b0, $sformatf(
                  "%s: descriptor %0d carries a clean DCI under %04h, record %s",
                  job.name,
                  index,
                  hfs_model_truth_rnti(
                      truth.handle, source
                  ),
                  header_text(
                      header
                  )
                  ));
          end
          found++;
        end else if (kind == 2) begin
          if (header[7:6] == 2'd0) begin
            bad++;
            check(1'b0, $sformatf(
                  "%s: descriptor %0d has nothing decodable, record %s",
                  job.name,
                  index,
                  header_text(
                      header
                  )
                  ));
          end
          absent++;
        end
        j += length;
      end
      check(bad == 0 && found > 0, $sformatf(
            "%s: truth of %0d found and %0d absent descriptors", job.name, found, absent));
    endfunction

    // ------------------------------------------------------------------------
    // desc_rules
    // ------------------------------------------------------------------------

    task automatic test_desc_rules();
      tb_job                 base = library_job("blind_lN");
      tb_job                 job;
      int                    words                          [$];
      record_expect_t        wanted                         [$];
      int                    list_size;
      int                    hypotheses;
      int                    budgets                        [$];
      int                    beats;
      logic           [31:0] value;

      if (base == null) return;
      base.release_model();
      list_size = small_list(4);
      env.sink.ready_percent = 100;
      env.source.gap_percent = 10;

      // Duplicates with equal and with different lists
      words = '{
          desc_word(0, 1, 23, 0),
          desc_word(0, 1, 23, 0),
          desc_word(0, 1, 23, 1),
          desc_word(2, 2, 70, 0),
          desc_word(2, 2, 70, 1),
          desc_word(0, 1, 23, 2),
          desc_word(2, 2, 70, 2),
          desc_word(0, 1, 23, 0)
      };
      job = compose("duplicates", base, words, list_size, 48);
      env.run_job(job, ORDER_BEFORE);
      wanted.delete();
      wanted.push_back(rec(0, ST_FOUND, 0, 0));
      wanted.push_back(rec(1, ST_FOUND, 0, 0));
      wanted.push_back(rec(2, ST_NOT_FOUND, 0, 0));
      wanted.push_back(rec(5, ST_NOT_FOUND, 0, 0));
      wanted.push_back(rec(7, ST_FOUND, 0, 0));
      wanted.push_back(rec(3, ST_FOUND, 3, 1));
      wanted.push_back(rec(4, ST_FOUND, 3, 2));
      wanted.push_back(rec(6, ST_NOT_FOUND, 3, 0));
      expect_records(job.name, wanted);
      expect_counters(job.name, 2, 6, 0, 0);
      job.release_model();

      // An invalid descriptor (empty list) sharing a key with valid ones. List 3
      // holds the right RNTI, but disabled.
      words = '{
          desc_word(4, 2, 71, 3),
          desc_word(4, 2, 71, 1),
          desc_word(4, 2, 71, 3),
          desc_word(4, 2, 71, 0),
          desc_word(8, 4, 140, 3),
          desc_word(8, 4, 140, 0),
          desc_word(8, 4, 140, 2),
          desc_word(12, 2, 45, 3)
      };
      job = compose("invalid member of a key", base, words, list_size, 48);
      job.rnti[24] = 'h0_718C;
      env.run_job(job, ORDER_AFTER);
      wanted.delete();
      wanted.push_back(rec(0, ST_INVALID, 0, 0));
      wanted.push_back(rec(1, ST_FOUND, 1, 2));
      wanted.push_back(rec(3, ST_FOUND, 1, 1));
      wanted.push_back(rec(2, ST_INVALID, 2, 0));
      wanted.push_back(rec(4, ST_INVALID, 4, 0));
      wanted.push_back(rec(5, ST_FOUND, 5, 4));
      wanted.push_back(rec(6, ST_FOUND, 5, 0));
      wanted.push_back(rec(7, ST_INVALID, 7, 0));
      expect_records(job.name, wanted);
      expect_counters(job.name, 2, 2, 0, 4);
      job.release_model();

      // Budget 1, then invalid descriptors of every kind after it
      words = '{
          desc_word(0, 1, 23, 0),
          desc_word(2, 2, 70, 0),
          desc_word(2, 2, 70, 3),
          desc_word(0, 1, 23, 1),
          desc_word(2, 2, 70, 1),
          desc_word(5, 3, 40, 0),
          desc_word(30, 4, 40, 0),
          desc_word(6, 1, 33, 0),
          desc_word(0, 1, 130, 0),
          desc_word(0, 1, 11, 0),
          desc_word(0, 4, 141, 0),
          desc_word(0, 0, 40, 0)
      };
      job = compose("invalid after the budget", base, words, list_size, 1);
      env.run_job(job, ORDER_BEFORE);
      wanted.delete();
      wanted.push_back(rec(0, ST_FOUND, 0, 0));
      wanted.push_back(rec(3, ST_NOT_FOUND, 0, 0));
      wanted.push_back(rec(1, ST_SKIPPED, 1, 0));
      wanted.push_back(rec(2, ST_INVALID, 2, 0));
      wanted.push_back(rec(4, ST_SKIPPED, 4, 0));
      for (int i = 5; i <= 11; i++)
        wanted.push_back(rec(i, i == 7 ? ST_SKIPPED : ST_INVALID, i, 0));
      expect_records(job.name, wanted);
      expect_counters(job.name, 1, 1, 3, 7);
      job.release_model();

      // The same queue with budget 0
      job = compose("budget 0", base, words, list_size, 0);
      env.run_job(job, ORDER_DURING);
      wanted.delete();
      for (int i = 0; i < words.size(); i++)
        wanted.push_back(rec(i, (i == 2 || i >= 5) && i != 7 ? ST_INVALID : ST_SKIPPED, i, 0));
      expect_records(job.name, wanted);
      expect_counters(job.name, 0, 0, 5, 7);
      job.release_model();

      // A short stream of 10 CCEs, with candidates on both sides of its end
      words = '{
          desc_word(0, 1, 23, 0),
          desc_word(8, 2, 45, 0),
          desc_word(8, 4, 140, 0),
          desc_word(9, 1, 33, 1),
          desc_word(10, 1, 33, 1),
          desc_word(0, 8, 50, 1),
          desc_word(0, 16, 50, 1),
          desc_word(2, 8, 50, 1),
          desc_word(3, 8, 50, 1)
      };
      job = compose("candidates at the loaded count", base, words, list_size, 48);
      while (job.llr.size() > 1085) void'(job.llr.pop_back());
      check(job.cce_count() == 10, "1085 LLRs load 10 CCEs");
      run_scanned(job, ORDER_BEFORE);
      job.release_model();

      // Budgets of 0, 1, H-1, H, H+1 and 63 over the full case and two more
      words = base.desc;
      words.push_back(desc_word(4, 2, 71, 3));
      words.push_back(desc_word(16, 8, 50, 2));
      job = compose("budget sweep", base, words, list_size, 63);
      void'(scan_records(job, 63));
      hypotheses = scan_counts[0];
      budgets = '{0, 1, hypotheses - 1, hypotheses, hypotheses + 1, 63};
      foreach (budgets[b]) begin
        job = compose(
            $sformatf(
                "budget %0d of %0d hypotheses", budgets[b], hypotheses
            ),
            base,
            words,
            list_size,
            budgets[b]
        );
        run_scanned(job, order_e'(b % 3));
        check(scan_counts[2] == 0 || budgets[b] < hypotheses, $sformatf(
              "budget %0d: no SKIPPED record at or above %0d hypotheses", budgets[b], hypotheses));
        job.release_model();
      end

      // 48 descriptors, and a 49th push refused
      words = base.desc;
      for (int i = 0; words.size() < QUEUE_DEPTH; i++) begin
        int word = base.desc[(7*i)%base.desc.size()];
        word = (word & int'(DESC_KEY_MASK)) | ((i % RNTI_LISTS) << 24);
        if (i % 9 == 4) word = desc_word(31, 2, 40, 0);
        if (i % 11 == 6) word = (word & ~'h1F00) | (3 << 8);
        words.push_back(word);
      end
      for (int pass = 0; pass < 2; pass++) begin
        record_list_t scanned;
        job = compose(
            pass == 0 ? "48 descriptors" : "48 descriptors, budget 9",
            base,
            words,
            list_size,
            pass == 0 ? 63 : 9
        );
        scanned = scan_records(job, job.budget);
        start_full(job, beats);
        env.wait_done(job);
        env.check_job(job, beats);
        expect_records(job.name, scanned);
        expect_counters(job.name, scan_counts[0], scan_counts[1], scan_counts[2], scan_counts[3]);
        job.release_model();
      end
      env.status(value);
      check(queue_count_of(value) == 0, "queue empty after the 48-descriptor jobs");
    endtask

    // Queue filled to 48, a 49th push, then START over a loaded stream
    task automatic start_full(tb_job job, output int beats);
      logic [31:0] value;
      job.build_model();
      beats = hfs_model_run(job.handle, env.l_max);
      check(job.desc.size() == QUEUE_DEPTH && hfs_model_record_count(job.handle) == QUEUE_DEPTH,
            $sformatf("%s: the model takes 48 descriptors", job.name));
      env.configure(job);
      write_refused(REG_DESC_PUSH, desc_word(1, 1, 30, 0), 4'b1111, {job.name, ": 49th push"},
                    1'b0);
      env.status(value);
      check(queue_count_of(value) == QUEUE_DEPTH, $sformatf(
            "%s: QUEUE_COUNT stays 48 (STATUS %08h)", job.name, value));
      env.apb.read(desc_addr(47), 32'(job.desc[47]) & DESC_MASK, '1, 1'b0, {
                   job.name, ": DESC[47] kept"});
      env.apb.read(desc_addr(0), 32'(job.desc[0]) & DESC_MASK, '1, 1'b0, {job.name, ": DESC[0] kept"
                   });
      env.load_stream(job);
      env.sink_mark = env.sink.data.size();
      env.start(job, 1'b0);
      env.take_edge = env.start_edge;
    endtask

    // ------------------------------------------------------------------------
    // pbch_rules
    // ------------------------------------------------------------------------

    task automatic test_pbch_rules();
      tb_job                 pbch = library_job("pbch_l1");
      tb_job                 job;
      logic           [31:0] value;
      int                    beats;
      int                    lengths                       [$];
      record_expect_t        wanted                        [$];

      if (pbch == null) return;
      pbch.name      = "PBCH after refused STARTs";
      pbch.list_size = env.l_max;
      hfs_model_set_cfg(pbch.handle, 1, env.l_max, pbch.budget);
      beats = hfs_model_run(pbch.handle, env.l_max);
      env.sink.ready_percent = 100;
      env.source.gap_percent = 10;

      // START refused with one and with 48 descriptors queued, the CORESET loaded
      env.load_stream(pbch);
      env.apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_CONFIG_ERR_BIT));
      env.apb.write(REG_JOB_CFG, job_cfg_word(1, env.l_max, 48));
      for (int pass = 0; pass < 2; pass++) begin
        int count = pass == 0 ? 1 : QUEUE_DEPTH;
        string what = $sformatf("PBCH START with %0d descriptors queued", count);
        env.status(value);
        for (int i = queue_count_of(value); i < count; i++)
        env.apb.write(REG_DESC_PUSH, desc_word(0, 8, 32, 0));
        env.apb.write(REG_CTRL, 32'(1 << CTRL_START_BIT), 4'b1111, 1'b1, what);
        env.wait_cycles(2);
        env.apb.read(REG_IRQ_STATUS, 32'(1 << IRQ_CONFIG_ERR_BIT), '1, 1'b0, {what, ": CONFIG_ERR"
                     });
        check(env.vif.irq, {what, ": irq with CONFIG_ERR enabled"});
        env.status(value);
        check(!value[STATUS_BUSY] && value[STATUS_LOADED] && cce_count_of(value
              ) == PBCH_CCES && queue_count_of(value
              ) == count && !env.vif.s_axis_tready && !env.vif.m_axis_tvalid, $sformatf(
              "%s: no job, CORESET still loaded, queue kept, no record (STATUS %08h)", what, value
              ));
        env.apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_CONFIG_ERR_BIT));
      end
      env.apb.write(REG_CTRL, 32'(1 << CTRL_CLEAR_QUEUE_BIT));

      // Accepted once the queue is empty, over the CORESET loaded before
      env.configure(pbch);
      env.sink_mark = env.sink.data.size();
      env.start(pbch, 1'b0);
      env.take_edge = env.start_edge;
      env.wait_done(pbch);
      env.check_job(pbch, beats);
      wanted.delete();
      wanted.push_back(rec(0, ST_FOUND, 0, 0));
      expect_records(pbch.name, wanted);
      check_pbch_header(pbch.name, ST_FOUND);
      expect_counters(pbch.name, 1, 0, 0, 0);

      // BUDGET 0 is ignored, START ahead of the stream
      job           = new("PBCH with BUDGET 0");
      job.mode      = 1;
      job.list_size = env.l_max;
      job.budget    = 0;
      job.llr       = pbch.llr;
      env.run_job(job, ORDER_AFTER);
      expect_records(job.name, wanted);
      expect_counters(job.name, 1, 0, 0, 0);
      job.release_model();

      // Short streams give INVALID; 857 LLRs pad to 108 beats, which is 8 CCEs
      lengths = '{756, 856, 8, 100, 857};
      foreach (lengths[n]) begin
        bit too_short = lengths[n] != 857;
        job           = new($sformatf("PBCH over %0d LLRs", lengths[n]));
        job.mode      = 1;
        job.list_size = env.l_max;
        for (int i = 0; i < lengths[n]; i++) job.llr.push_back(pbch.llr[i]);
        env.run_job(job, n % 2 == 0 ? ORDER_BEFORE : ORDER_AFTER);
        wanted.delete();
        wanted.push_back(rec(0, too_short ? ST_INVALID : ST_FOUND, 0, 0));
        expect_records(job.name, wanted);
        check_pbch_header(job.name, too_short ? ST_INVALID : ST_FOUND);
        expect_counters(job.name, too_short ? 0 : 1, 0, 0, too_short ? 1 : 0);
        job.release_model();
      end

      // A full CORESET whose first 8 CCEs hold the block
      job           = new("PBCH in a full CORESET");
      job.mode      = 1;
      job.list_size = env.l_max;
      job.llr       = pbch.llr;
      while (job.llr.size() < CORESET_LLRS) job.llr.push_back(env.rng.range(-32, 31));
      env.run_job(job, ORDER_DURING);
      wanted.delete();
      wanted.push_back(rec(0, ST_FOUND, 0, 0));
      expect_records(job.name, wanted);
      job.release_model();
      pbch.release_model();
    endtask

    // Fixed fields of the PBCH record header
    function void check_pbch_header(string what, int status);
      logic [63:0] header = env.sink.data.size() > env.sink_mark ? env.sink.data[env.sink_mark] : '0;
      bit ok = env.sink.data.size() > env.sink_mark && header[5:0] == 0 && int'(header[7:6]) == status
          && header[13:8] == 0 && header[15:14] == 0 && header[19] && int'(header[27:20]) == PBCH_A
          && int'(header[36:32]) == PBCH_CCES && header[44:40] == 0
          && {header[47:45], header[39:37], header[31:28]} == 0;
      if (status != ST_FOUND) ok = ok && header[18:16] == 0 && header[63:48] == 0;
      check(ok, $sformatf("%s: PBCH header fields (%s)", what, header_text(header)));
    endfunction

    // ------------------------------------------------------------------------
    // stream_rules
    // ------------------------------------------------------------------------

    task automatic test_stream_rules();
      tb_job                  base = library_job("blind_lN");
      tb_job                  slot                           [6];
      tb_job                  mix;
      int                     list_size;
      int                     beats;
      int                     beats_next;
      int                     valid_cycles;
      int                     start_taken;
      int                     half;
      bit                     aborted;
      logic            [31:0] value;
      longint unsigned        seen_edge;

      if (base == null) return;
      base.release_model();
      list_size = small_list(2);
      env.sink.ready_percent = 100;
      env.source.gap_percent = 10;

      // Slots 1, 3 and 5 hold the case CORESET, slots 2 and 4 the same turned
      // by 16 CCEs, so any mix-up between neighbours changes the records.
      for (int n = 1; n <= 5; n++) begin
        slot[n] = compose($sformatf("slot %0d", n), base, base.desc, list_size, 48);
        if (n % 2 == 0) slot[n].llr = rotate(base.llr, CORESET_LLRS / 2);
        slot[n].build_model();
      end
      check(records_differ(slot[1], slot[2]), "slots 1 and 2 give different records in the model");

      // Slot 1 loaded ahead of START
      env.run_job(slot[1], ORDER_BEFORE);

      // START before slot 2: the job waits and does not decode slot 1 again
      beats = hfs_model_run(slot[2].handle, env.l_max);
      env.configure(slot[2]);
      env.sink_mark = env.sink.data.size();
      env.start(slot[2], 1'b0);
      watch_output(2000, valid_cycles);
      env.status(value);
      check(
          value[STATUS_BUSY] && !value[STATUS_LOADED] && !value[STATUS_RECEIVING]
            && valid_cycles == 0,
          $sformatf(
          "START before slot 2: BUSY, nothing loaded, no output for 2000 cycles (STATUS %08h, %0d valid)",
          value,
          valid_cycles
          ));
      env.apb.read(REG_CNT_DECODED, 0, '1, 1'b0, "no hypothesis issued while the job waits");
      env.send_stream(slot[2]);
      env.take_edge = env.source.last_edge;
      env.wait_done(slot[2]);
      env.check_job(slot[2], beats);

      // START in the middle of slot 3, while the buffer still holds slot 2
      mix  = compose("mix of slots 3 and 2", base, base.desc, list_size, 48);
      half = slot[3].beats() / 2;
      for (int i = 0; i < LLRS_PER_BEAT * half; i++) mix.llr[i] = slot[3].llr[i];
      for (int i = LLRS_PER_BEAT * half; i < mix.llr.size(); i++) mix.llr[i] = slot[2].llr[i];
      mix.build_model();
      check(records_differ(slot[3], mix) && records_differ(slot[3], slot[2]),
            "slot 3 differs from slot 2 and from a mix of both in the model");
      mix.release_model();
      beats = hfs_model_run(slot[3].handle, env.l_max);
      env.configure(slot[3]);
      env.sink_mark = env.sink.data.size();
      fork
        env.source.send(slot[3].llr, aborted);
        begin
          while (env.source.taken < half || !env.source.active) @(posedge env.vif.clk);
          env.status(value);
          check(value[STATUS_RECEIVING] && !value[STATUS_LOADED], $sformatf(
                "half of slot 3 received: RECEIVING 1, LOADED 0 (STATUS %08h)", value));
          env.start(slot[3], 1'b0);
          start_taken = env.source.taken;
        end
      join
      check(!aborted && env.source.taken == slot[3].beats() && start_taken < slot[3].beats(),
            $sformatf(
            "slot 3 taken whole with START after beat %0d of %0d", start_taken, slot[3].beats()));
      env.take_edge = env.source.last_edge;
      env.wait_done(slot[3]);
      check(
          env.sink.data.size() == env.sink_mark || env.sink.when[env.sink_mark
            ] > env.source.last_edge,
          "no record of slot 3 before its TLAST");
      env.check_job(slot[3], beats);

      // Two jobs back to back: slot 5 is offered while the job over slot 4 runs
      env.configure(slot[4]);
      beats = hfs_model_run(slot[4].handle, env.l_max);
      env.load_stream(slot[4]);
      env.sink_mark = env.sink.data.size();
      env.start(slot[4], 1'b0);
      env.take_edge = env.start_edge;
      fork
        env.source.send(slot[5].llr, aborted);
      join_none
      env.wait_done(slot[4]);
      seen_edge = env.done_edge;
      env.check_job(slot[4], beats);
      check(env.source.taken > 0 && env.source.first_edge == seen_edge - 1, $sformatf(
            "slot 5 held off during the job, first beat in the first idle cycle (edge %0d, JOB_DONE seen %0d)",
            env.source.first_edge,
            seen_edge
            ));
      beats = hfs_model_run(slot[5].handle, env.l_max);
      env.configure(slot[5]);
      env.sink_mark = env.sink.data.size();
      env.start(slot[5], 1'b0);
      env.wait_done(slot[5]);
      check(!aborted && env.source.taken == slot[5].beats(), "slot 5 taken whole");
      env.take_edge = env.source.last_edge > env.start_edge ? env.source.last_edge : env.start_edge;
      env.check_job(slot[5], beats);
      for (int n = 1; n <= 5; n++) slot[n].release_model();

      held_streams(base, list_size);
      overflow(base, list_size);
      tlast_discard(base, list_size);
    endtask

    // A second CORESET right behind a loaded one, held until the job ends,
    // and one released by DISCARD
    task automatic held_streams(tb_job base, int list_size);
      tb_job                  first = compose("loaded slot A", base, base.desc, list_size, 48);
      tb_job                  second = compose("held slot B", base, base.desc, list_size, 48);
      int                     beats;
      bit                     aborted;
      logic            [31:0] value;
      longint unsigned        seen_edge;

      second.llr = rotate(base.llr, CORESET_LLRS / 2);
      first_done = 1'b0;
      fork
        begin
          env.source.send(first.llr, aborted);
          first_last_edge = env.source.last_edge;
          first_done = 1'b1;
          env.source.send(second.llr, aborted);
        end
      join_none
      while (!first_done) @(posedge env.vif.clk);
      env.wait_cycles(400);
      env.status(value);
      check(
          env.source.taken == 0 && env.source.active && value[STATUS_LOADED]
            && !value[STATUS_RECEIVING] && cce_count_of(
          value) == CCE_DEPTH, $sformatf(
          "slot B offered right behind slot A's TLAST is held (%0d taken, STATUS %08h)",
          env.source.taken,
          value
          ));
      start_loaded(first, beats);
      env.wait_done(first);
      seen_edge = env.done_edge;
      env.check_job(first, beats);
      check(env.source.taken > 0 && env.source.first_edge == seen_edge - 1, $sformatf(
            "slot B held until the job ends, first beat in the first idle cycle (edge %0d, JOB_DONE seen %0d)",
            env.source.first_edge,
            seen_edge
            ));
      while (env.source.active) @(posedge env.vif.clk);
      check(!aborted && env.source.taken == second.beats(), "slot B taken whole after the job");
      start_loaded(second, beats);
      env.wait_done(second);
      env.check_job(second, beats);
      first.release_model();
      second.release_model();

      // DISCARD drops slot A and lets the held slot B in
      first = compose("discarded slot A", base, base.desc, list_size, 48);
      second = compose("slot B after DISCARD", base, base.desc, list_size, 48);
      second.llr = rotate(base.llr, CORESET_LLRS / 2);
      env.load_stream(first);
      fork
        env.source.send(second.llr, aborted);
      join_none
      env.wait_cycles(200);
      check(env.source.taken == 0 && !env.vif.s_axis_tready, "slot B held while slot A is loaded");
      env.apb.write(REG_CTRL, 32'(1 << CTRL_DISCARD_BIT), 4'b1111, 1'b0, "DISCARD of slot A");
      seen_edge = env.apb.last_edge;
      while (env.source.taken == 0 && env.vif.cycle < seen_edge + 50) @(posedge env.vif.clk);
      check(env.source.taken > 0 && env.source.first_edge == seen_edge + 1, $sformatf(
            "slot B flows from the cycle DISCARD takes effect (first beat edge %0d, DISCARD %0d)",
            env.source.first_edge,
            seen_edge
            ));
      while (env.source.active) @(posedge env.vif.clk);
      env.status(value);
      check(!aborted && value[STATUS_LOADED] && cce_count_of(value) == CCE_DEPTH, $sformatf(
            "slot B loaded after DISCARD (STATUS %08h)", value));
      start_loaded(second, beats);
      env.wait_done(second);
      env.check_job(second, beats);
      first.release_model();
      second.release_model();
    endtask

    // Streams at, one beat past and far past 32 CCEs
    task automatic overflow(tb_job base, int list_size);
      tb_job        job;
      int           beats;
      bit           aborted;
      logic  [31:0] value;
      int           lengths [3];
      int           pauses  [3];

      lengths = '{CORESET_LLRS, CORESET_LLRS + LLRS_PER_BEAT, CORESET_LLRS + 8 * 61 + 3};
      pauses  = '{-1, MAX_BEATS, MAX_BEATS + 20};
      foreach (lengths[n]) begin
        clear_loaded();
        env.apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_STREAM_ERR_BIT));
        env.apb.write(REG_IRQ_STATUS, 32'h7);
        job = compose($sformatf("stream of %0d LLRs", lengths[n]), base, base.desc, list_size, 48);
        for (int i = job.llr.size(); i < lengths[n]; i++) job.llr.push_back(env.rng.range(-32, 31));
        env.source.gap_percent  = 0;
        env.source.pause_before = pauses[n];
        env.source.resume_at    = '1;
        fork
          count_stalls();
        join_none
        fork
          env.source.send(job.llr, aborted);
        join_none
        @(posedge env.vif.clk);
        if (pauses[n] >= 0) begin
          while (!env.source.paused) @(posedge env.vif.clk);
          env.apb.read_value(REG_IRQ_STATUS, value);
          check(value[IRQ_STREAM_ERR_BIT] == (pauses[n] > MAX_BEATS), $sformatf(
                "%s: STREAM_ERR %0d after %0d beats", job.name, value[IRQ_STREAM_ERR_BIT], pauses[n]
                ));
          env.status(value);
          check(value[STATUS_RECEIVING] && !value[STATUS_LOADED] && cce_count_of(value) == 0,
                $sformatf("%s: RECEIVING, CCE_COUNT not yet latched (STATUS %08h)", job.name, value
                ));
          env.source.resume_at = env.vif.cycle + 2;
        end
        while (env.source.active) @(posedge env.vif.clk);
        watching = 1'b0;
        env.source.pause_before = -1;
        env.source.gap_percent = 10;
        env.wait_cycles(2);
        env.status(value);
        check(
            !aborted && env.source.taken == job.beats() && stalls == 0 && value[STATUS_LOADED]
              && cce_count_of(
            value) == CCE_DEPTH, $sformatf(
            "%s: %0d beats taken without a stall, LOADED, CCE_COUNT 32 (STATUS %08h, %0d stalls)",
            job.name,
            env.source.taken,
            value,
            stalls
            ));
        env.apb.read(REG_IRQ_STATUS, 32'(n > 0) << IRQ_STREAM_ERR_BIT, '1, 1'b0, {
                     job.name, ": STREAM_ERR only past 432 beats"});
        check(env.vif.irq == (n > 0), {job.name, ": irq follows STREAM_ERR"});
        env.apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_STREAM_ERR_BIT));
        start_loaded(job, beats);
        env.wait_done(job);
        env.check_job(job, beats);
        job.release_model();

        // Only the first 32 CCEs count
        if (n > 0) begin
          tb_job kept = compose("first 32 CCEs", base, base.desc, list_size, 48);
          kept.llr = job.llr;
          while (kept.llr.size() > CORESET_LLRS) void'(kept.llr.pop_back());
          kept.build_model();
          job.build_model();
          check(!records_differ(kept, job), {job.name, ": the model uses the first 32 CCEs only"});
          kept.release_model();
          job.release_model();
        end
      end
    endtask

    // LOADED and CCE_COUNT cleared by a DISCARD, loading a one-beat stream first if needed
    task automatic clear_loaded();
      logic [31:0] value;
      int          beat    [$] = '{1, 2, 3, 4, 5, 6, 7, 8};
      bit          aborted;
      env.status(value);
      if (!value[STATUS_LOADED]) env.source.send(beat, aborted);
      env.apb.write(REG_CTRL, 32'(1 << CTRL_DISCARD_BIT));
      env.status(value);
      check(!value[STATUS_LOADED] && cce_count_of(value) == 0, $sformatf(
            "DISCARD clears LOADED and CCE_COUNT (STATUS %08h)", value), 1'b1);
    endtask

    // DISCARD with its access phase one cycle before, in and after the TLAST
    // cycle; in that cycle it has no effect and the CORESET stays loaded.
    task automatic tlast_discard(tb_job base, int list_size);
      tb_job job = compose("DISCARD in the TLAST cycle", base, base.desc, list_size, 48);
      logic [31:0] rdata;
      logic [31:0] value;
      bit err;
      bit done;
      bit aborted;
      int beats;
      longint unsigned tlast_at;

      job.llr = rotate(base.llr, LLRS_PER_CCE * 5);
      for (int offset = -1; offset <= 1; offset++) begin
        clear_loaded();
        env.source.pause_before = job.beats() - 1;
        env.source.resume_at    = '1;
        fork
          env.source.send(job.llr, aborted);
        join_none
        while (!env.source.paused) @(posedge env.vif.clk);
        tlast_at = env.vif.cycle + 4;
        env.source.resume_at = tlast_at;
        while (env.vif.cycle + 1 < tlast_at + longint'(offset)) @(posedge env.vif.clk);
        env.apb.transfer(1'b1, REG_CTRL, 32'(1 << CTRL_DISCARD_BIT), 4'b1111, rdata, err, done);
        while (env.source.active) @(posedge env.vif.clk);
        env.source.pause_before = -1;
        env.status(value);
        check(
            done && !err && !aborted && env.source.last_edge == tlast_at + 1
              && env.apb.last_edge == tlast_at + 1 + longint'(offset),
            $sformatf("DISCARD offset %0d: access phase and TLAST beat placed as intended", offset
            ));
        if (offset < 0)
          check(value[STATUS_LOADED] && cce_count_of(value) == job.cce_count(), $sformatf(
                "DISCARD a cycle before the TLAST cycle: no effect, CORESET loaded (STATUS %08h)",
                value
                ));
        else if (offset == 0)
          check(value[STATUS_LOADED] && cce_count_of(value) == job.cce_count(), $sformatf(
                "DISCARD in the TLAST cycle: no effect, CORESET loaded (STATUS %08h)", value));
        else
          check(!value[STATUS_LOADED] && cce_count_of(value) == 0, $sformatf(
                "DISCARD a cycle after TLAST drops the CORESET (STATUS %08h)", value));
      end

      // The CORESET that survived a DISCARD in its TLAST cycle is the one decoded
      clear_loaded();
      env.source.pause_before = job.beats() - 1;
      env.source.resume_at    = '1;
      fork
        env.source.send(job.llr, aborted);
      join_none
      while (!env.source.paused) @(posedge env.vif.clk);
      tlast_at = env.vif.cycle + 4;
      env.source.resume_at = tlast_at;
      while (env.vif.cycle + 1 < tlast_at) @(posedge env.vif.clk);
      env.apb.transfer(1'b1, REG_CTRL, 32'(1 << CTRL_DISCARD_BIT), 4'b1111, rdata, err, done);
      while (env.source.active) @(posedge env.vif.clk);
      env.source.pause_before = -1;
      start_loaded(job, beats);
      env.wait_done(job);
      env.check_job(job, beats);
      job.release_model();
    endtask

    // ------------------------------------------------------------------------
    // access
    // ------------------------------------------------------------------------

    // 0 unmapped, 1 RO, 2 RW, 3 WO, 4 W1C
    function int reg_kind(int addr);
      int word = addr & ~3;
      if (word == int'(REG_ID) || word == int'(REG_PARAM) || word == int'(REG_STATUS)) return 1;
      if (word >= int'(REG_CNT_DECODED) && word <= int'(REG_CNT_CYCLES)) return 1;
      if (word == int'(REG_CTRL) || word == int'(REG_DESC_PUSH)) return 3;
      if (word == int'(REG_JOB_CFG) || word == int'(REG_IRQ_ENABLE)) return 2;
      if (word == int'(REG_IRQ_STATUS)) return 4;
      if (word >= int'(REG_RNTI_BASE) && word < int'(REG_RNTI_BASE) + 4 * RNTI_ENTRIES) return 2;
      if (word >= int'(REG_DESC_BASE) && word < int'(REG_DESC_BASE) + 4 * QUEUE_DEPTH) return 1;
      return 0;
    endfunction

    // Read value of a mapped register on an idle block after reset
    function logic [31:0] idle_value(int addr);
      int word = addr & ~3;
      if (word == int'(REG_ID)) return BLOCK_ID;
      if (word == int'(REG_PARAM))
        return 32'(env.l_max_param) | (32'(QUEUE_DEPTH) << 16) | (32'(CCE_DEPTH) << 24);
      if (word == int'(REG_JOB_CFG)) return JOB_CFG_RESET;
      return 0;
    endfunction

    task automatic test_access();
      apb_driver        apb = env.apb;
      logic      [31:0] value;
      logic      [31:0] rdata;
      bit               err;
      bit               done;
      int               errors;
      int               mapped = 0;
      tb_job            base = library_job("blind_lN");
      tb_job            job;

      if (base == null) return;
      base.release_model();

      // Every word address, read with random strobes and written when not RW
      errors = checks_failed;
      for (int addr = 0; addr < 4096; addr += 4) begin
        int kind = reg_kind(addr);
        apb.read_strb = 4'(env.rng.next());
        apb.transfer(1'b0, 12'(addr + env.rng.range(0, 3)), '0, 4'b0000, rdata, err, done);
        check(done && err == (kind == 0) && rdata == (kind == 0 ? 32'h0 : idle_value(addr)),
              $sformatf(
              "read 0x%03h (kind %0d): prdata %08h pslverr %0d, expected %08h pslverr %0d",
              addr,
              kind,
              rdata,
              err,
              kind == 0 ? 32'h0 : idle_value(
                  addr
              ),
              kind == 0
              ), 1'b1);
        if (kind != 0) mapped++;
        if (kind == 0 || kind == 1)
          write_refused(12'(addr), env.rng.next(), 4'b1111, kind == 0 ? "unmapped" : "read-only");
      end
      apb.read_strb = 4'b0000;
      check(checks_failed == errors && mapped == 13 + RNTI_ENTRIES + QUEUE_DEPTH, $sformatf(
            "%0d mapped registers read with any pstrb, unmapped and RO writes refused with prdata zero",
            mapped
            ));

      // Nothing changed by the refused writes
      errors = checks_failed;
      for (int addr = 0; addr < 4096; addr += 4)
        if (reg_kind(addr) != 0) apb.read(12'(addr), idle_value(addr), '1, 1'b0, "", 1'b1);
      check(checks_failed == errors, "every register still at its reset value after the sweep");

      access_strobes();
      access_ctrl(base);
      access_w1c(base);

      // Locks in the three phases of a job
      job = compose("locked job", base, base.desc, env.l_max, 48);
      job.build_model();
      begin
        int beats = hfs_model_run(job.handle, env.l_max);
        int valid_cycles;
        env.configure(job);
        env.sink_mark = env.sink.data.size();
        env.start(job, 1'b0);
        env.wait_cycles(10);
        lock_sweep(job, "waiting for the CORESET");
        env.sink.hold = 1'b1;
        env.send_stream(job);
        env.take_edge = env.source.last_edge;
        lock_sweep(job, "decoding");
        while (!env.vif.m_axis_tvalid) @(posedge env.vif.clk);
        watch_output(20, valid_cycles);
        lock_sweep(job, "records held at the output");
        env.sink.hold = 1'b0;
        env.wait_done(job);
        env.check_job(job, beats);
      end
      job.release_model();

      // Writes accepted again after the job
      apb.write(REG_JOB_CFG, job_cfg_word(0, 2, 5), 4'b1111, 1'b0,
                "JOB_CFG writable after the job");
      apb.read(REG_JOB_CFG, job_cfg_word(0, 2, 5), '1, 1'b0, "JOB_CFG read back after the job");
      apb.write(REG_JOB_CFG, JOB_CFG_RESET);
    endtask

    // Only pstrb 4'b1111 writes; any other pattern is refused on every
    // writable register, and the low address bits are ignored.
    task automatic access_strobes();
      apb_driver        apb = env.apb;
      logic      [31:0] value;
      int               errors = checks_failed;
      tb_job            job = new("strobe CORESET");

      env.random_llrs(job, LLRS_PER_CCE * 2);
      env.load_stream(job);
      apb.write(rnti_addr(13), 32'h0001_2222);
      apb.write(REG_DESC_PUSH, desc_word(1, 1, 30, 1));
      apb.write(REG_JOB_CFG, job_cfg_word(0, 0, 7));

      // Partial writes, with LIST_SIZE 0 so that a START taken by mistake
      // would raise CONFIG_ERR
      for (int strb = 0; strb < 15; strb++) begin
        write_refused(REG_JOB_CFG, job_cfg_word(1, 3, 9), 4'(strb), "JOB_CFG partial");
        write_refused(REG_IRQ_ENABLE, 32'h7, 4'(strb), "IRQ_ENABLE partial");
        write_refused(REG_DESC_PUSH, desc_word(2, 2, 40, 0), 4'(strb), "DESC_PUSH partial");
        write_refused(rnti_addr(13), 32'h0001_5555, 4'(strb), "RNTI partial");
        write_refused(rnti_addr(31), 32'h0001_5555, 4'(strb), "RNTI partial");
        write_refused(REG_CTRL, 32'(1 << CTRL_START_BIT), 4'(strb), "START partial");
        write_refused(REG_CTRL, 32'(1 << CTRL_DISCARD_BIT), 4'(strb), "DISCARD partial");
        write_refused(REG_CTRL, 32'(1 << CTRL_CLEAR_QUEUE_BIT), 4'(strb), "CLEAR_QUEUE partial");
        write_refused(REG_ID, 32'h0, 4'(strb), "ID partial");
        write_refused(12'h040, 32'h0, 4'(strb), "unmapped partial");
      end
      apb.read(REG_IRQ_STATUS, 0, '1, 1'b0, "no CONFIG_ERR from partial START writes", 1'b1);

      // A partial W1C write leaves CONFIG_ERR set
      apb.write(REG_CTRL, 32'(1 << CTRL_START_BIT), 4'b1111, 1'b1, "START with LIST_SIZE 0");
      for (int strb = 0; strb < 15; strb++)
        write_refused(REG_IRQ_STATUS, 32'h7, 4'(strb), "IRQ_STATUS partial");
      apb.read(REG_JOB_CFG, job_cfg_word(0, 0, 7), '1, 1'b0, "", 1'b1);
      apb.read(REG_IRQ_ENABLE, 0, '1, 1'b0, "", 1'b1);
      apb.read(REG_IRQ_STATUS, 32'(1 << IRQ_CONFIG_ERR_BIT), '1, 1'b0, "", 1'b1);
      apb.read(rnti_addr(13), 32'h0001_2222, '1, 1'b0, "", 1'b1);
      apb.read(rnti_addr(31), 0, '1, 1'b0, "", 1'b1);
      apb.read(desc_addr(0), desc_word(1, 1, 30, 1), '1, 1'b0, "", 1'b1);
      apb.read(desc_addr(1), 0, '1, 1'b0, "", 1'b1);
      env.status(value);
      check(!value[STATUS_BUSY] && value[STATUS_LOADED] && queue_count_of(value) == 1, $sformatf(
            "STATUS after partial writes: idle, loaded, one descriptor (%08h)", value), 1'b1);
      check(checks_failed == errors && !env.vif.irq,
            "15 partial strobes refused with no effect on every writable register");

      // Byte address bits 1:0 on writes
      apb.write(REG_JOB_CFG + 1, job_cfg_word(0, 2, 5), 4'b1111, 1'b0, "JOB_CFG at offset 1");
      apb.read(REG_JOB_CFG, job_cfg_word(0, 2, 5), '1, 1'b0, "JOB_CFG written at offset 1");
      apb.write(REG_IRQ_ENABLE + 3, 32'h2, 4'b1111, 1'b0, "IRQ_ENABLE at offset 3");
      apb.read(REG_IRQ_ENABLE + 2, 32'h2, '1, 1'b0, "IRQ_ENABLE written at offset 3");
      apb.write(REG_IRQ_ENABLE, 0);
      apb.write(REG_DESC_PUSH + 2, desc_word(3, 4, 60, 2), 4'b1111, 1'b0, "DESC_PUSH at offset 2");
      apb.read(desc_addr(1) + 1, desc_word(3, 4, 60, 2), '1, 1'b0, "DESC[1] pushed at offset 2");
      apb.write(REG_IRQ_STATUS + 1, 32'(1 << IRQ_CONFIG_ERR_BIT), 4'b1111, 1'b0,
                "IRQ_STATUS at offset 1");
      apb.read(REG_IRQ_STATUS, 0, '1, 1'b0, "CONFIG_ERR cleared at offset 1");
      apb.write(REG_CTRL + 1, 32'(1 << CTRL_CLEAR_QUEUE_BIT), 4'b1111, 1'b0,
                "CLEAR_QUEUE at offset 1");
      apb.write(REG_CTRL + 3, 32'(1 << CTRL_DISCARD_BIT), 4'b1111, 1'b0, "DISCARD at offset 3");
      env.status(value);
      check(!value[STATUS_LOADED] && queue_count_of(value) == 0, $sformatf(
            "CTRL written at offsets 1 and 3 (STATUS %08h)", value));
      apb.write(rnti_addr(13), 0);
      apb.write(REG_JOB_CFG, JOB_CFG_RESET);
    endtask

    // CTRL: no bit, one bit with unlisted bits, several bits with an invalid
    // configuration (void before START is judged, so no CONFIG_ERR)
    task automatic access_ctrl(tb_job base);
      apb_driver        apb = env.apb;
      logic      [31:0] value;
      int               multiple                  [4] = '{3, 5, 6, 7};
      tb_job            job = new("CTRL CORESET");

      env.random_llrs(job, LLRS_PER_CCE * 3);
      env.load_stream(job);
      apb.write(REG_DESC_PUSH, desc_word(0, 1, 40, 0));
      apb.write(REG_DESC_PUSH, desc_word(1, 1, 40, 0));
      apb.write(REG_JOB_CFG, job_cfg_word(2, 1, 48));
      apb.write(REG_CTRL, 0, 4'b1111, 1'b0, "CTRL 0 while idle");
      apb.write(REG_CTRL, 32'hFFFF_FFF8, 4'b1111, 1'b0, "CTRL with only unlisted bits");
      foreach (multiple[i]) begin
        write_refused(REG_CTRL, 32'(multiple[i]), 4'b1111, $sformatf("CTRL = %0d", multiple[i]),
                      1'b0);
        write_refused(REG_CTRL, 32'hFFFF_FFF8 | 32'(multiple[i]), 4'b1111, "CTRL several bits");
      end
      env.wait_cycles(2);
      env.status(value);
      check(!value[STATUS_BUSY] && value[STATUS_LOADED] && cce_count_of(value
            ) == 3 && queue_count_of(value) == 2, $sformatf(
            "no command taken from empty or multi-bit CTRL writes (STATUS %08h)", value));
      apb.read(REG_IRQ_STATUS, 0, '1, 1'b0, "no CONFIG_ERR from multi-bit CTRL writes");

      // One bit with unlisted bits set is taken
      apb.write(REG_CTRL, 32'hFFFF_FFF8 | 32'(1 << CTRL_START_BIT), 4'b1111, 1'b1,
                "START with unlisted bits and MODE 2");
      apb.read(REG_IRQ_STATUS, 32'(1 << IRQ_CONFIG_ERR_BIT), '1, 1'b0,
               "CONFIG_ERR from a single START (configuration invalid)");
      apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_CONFIG_ERR_BIT));
      apb.write(REG_CTRL, 32'hFFFF_FFF8 | 32'(1 << CTRL_CLEAR_QUEUE_BIT), 4'b1111, 1'b0,
                "CLEAR_QUEUE with unlisted bits");
      apb.write(REG_CTRL, 32'hFFFF_FFF8 | 32'(1 << CTRL_DISCARD_BIT), 4'b1111, 1'b0,
                "DISCARD with unlisted bits");
      env.status(value);
      check(!value[STATUS_LOADED] && cce_count_of(value) == 0 && queue_count_of(value) == 0,
            $sformatf("single commands with unlisted bits taken (STATUS %08h)", value));
      apb.write(REG_CTRL, 32'(1 << CTRL_CLEAR_QUEUE_BIT), 4'b1111, 1'b0,
                "CLEAR_QUEUE on an empty queue");
      apb.write(REG_CTRL, 32'(1 << CTRL_DISCARD_BIT), 4'b1111, 1'b0, "DISCARD with nothing loaded");
      apb.read(REG_CTRL, 0, '1, 1'b0, "CTRL reads zero");
      apb.read(REG_DESC_PUSH, 0, '1, 1'b0, "DESC_PUSH reads zero");
      apb.write(REG_JOB_CFG, JOB_CFG_RESET);
    endtask

    // Each W1C bit clears alone, and irq follows the enables one cycle later
    task automatic access_w1c(tb_job base);
      apb_driver apb = env.apb;
      logic [31:0] value;
      int idle_percent = apb.idle_percent;
      tb_job job = new("long CORESET");
      int order[3] = '{IRQ_STREAM_ERR_BIT, IRQ_CONFIG_ERR_BIT, IRQ_JOB_DONE_BIT};

      apb.idle_percent = 0;

      // All three causes: a refused START, a long stream and an empty job
      apb.write(REG_JOB_CFG, job_cfg_word(0, 0, 48));
      apb.write(REG_CTRL, 32'(1 << CTRL_START_BIT), 4'b1111, 1'b1, "START with LIST_SIZE 0");
      apb.write(REG_JOB_CFG, JOB_CFG_RESET);
      env.random_llrs(job, CORESET_LLRS + 16);
      env.send_stream(job);
      apb.write(REG_CTRL, 32'(1 << CTRL_START_BIT), 4'b1111, 1'b0, "START of an empty job");
      env.wait_cycles(10);
      apb.read(REG_IRQ_STATUS, 32'h7, '1, 1'b0, "JOB_DONE, STREAM_ERR and CONFIG_ERR all set");
      apb.write(REG_CTRL, 32'(1 << CTRL_DISCARD_BIT));

      // Enables
      for (int enable = 0; enable < 8; enable++) irq_step(32'h0, 32'(enable), 3'h7);
      for (int enable = 7; enable >= 0; enable--) irq_step(32'h0, 32'(enable), 3'h7);

      // Writes of zero and of unlisted bits leave every bit alone
      apb.write(REG_IRQ_ENABLE, 32'h7);
      apb.write(REG_IRQ_STATUS, 0);
      apb.write(REG_IRQ_STATUS, 32'hFFFF_FFF8);
      apb.read(REG_IRQ_STATUS, 32'h7, '1, 1'b0, "W1C writes of zero and unlisted bits");

      // One bit at a time, with irq held by the ones left
      begin
        logic [2:0] left = 3'h7;
        foreach (order[i]) begin
          logic [2:0] bit_mask = 3'(1 << order[i]);
          left = left & ~bit_mask;
          irq_step(32'(bit_mask), 32'h7, left);
          apb.write(REG_IRQ_STATUS, 32'(bit_mask));
          apb.read(REG_IRQ_STATUS, 32'(left), '1, 1'b0, $sformatf(
                   "W1C of bit %0d twice leaves %03b", order[i], left));
        end
      end

      // A single enable only sees its own cause
      for (int cause = 0; cause < IRQ_W; cause++) begin
        apb.write(REG_JOB_CFG, job_cfg_word(0, 0, 48));
        apb.write(REG_CTRL, 32'(1 << CTRL_START_BIT), 4'b1111, 1'b1);
        apb.write(REG_JOB_CFG, JOB_CFG_RESET);
        irq_step(32'h0, 32'(1 << cause), 3'(1 << IRQ_CONFIG_ERR_BIT));
        irq_step(32'(1 << IRQ_CONFIG_ERR_BIT), 32'(1 << cause), 3'h0);
      end
      apb.write(REG_IRQ_ENABLE, 0);
      apb.idle_percent = idle_percent;
    endtask

    // One write of IRQ_STATUS (when clear is not zero) or of IRQ_ENABLE, with
    // irq checked in the two cycles after it
    task automatic irq_step(logic [31:0] clear, logic [31:0] enable, logic [2:0] causes);
      logic  [31:0] before_enable;
      logic  [31:0] before_status;
      string        what = "enable";
      bit           level_before;
      bit           level_after;
      bit           first;
      bit           second;
      env.apb.read_value(REG_IRQ_ENABLE, before_enable);
      env.apb.read_value(REG_IRQ_STATUS, before_status);
      if (clear != 0 && before_enable != enable) begin
        env.apb.write(REG_IRQ_ENABLE, enable);
        before_enable = enable;
      end
      level_before = |(before_enable[2:0] & before_status[2:0]);
      level_after  = |(enable[2:0] & causes);
      if (clear != 0) what = "W1C";
      if (clear != 0) env.apb.write(REG_IRQ_STATUS, clear);
      else env.apb.write(REG_IRQ_ENABLE, enable);
      @(posedge env.vif.clk);
      first = env.vif.irq;
      @(posedge env.vif.clk);
      second = env.vif.irq;
      check(first == level_before && second == level_after, $sformatf(
            "irq %0d then %0d after %s %03b with causes %03b (expected %0d then %0d)",
            first,
            second,
            what,
            clear != 0 ? clear[2:0] : enable[2:0],
            causes,
            level_before,
            level_after
            ));
    endtask

    // Every locked register refused while BUSY, every register readable, the
    // interrupt registers writable.
    task automatic lock_sweep(tb_job job, string phase);
      apb_driver apb = env.apb;
      logic [31:0] value;
      logic [31:0] cfg = job_cfg_word(job.mode, job.list_size, job.budget);
      int errors = checks_failed;
      int ctrl_values[$] = '{0, 1, 2, 4, 3, 5, 6, 7};

      write_refused(REG_JOB_CFG, env.rng.next(), 4'b1111, "JOB_CFG");
      write_refused(REG_JOB_CFG, job_cfg_word(0, 1, 1), 4'b1111, "JOB_CFG");
      for (int e = 0; e < RNTI_ENTRIES; e++)
        write_refused(rnti_addr(e), env.rng.next() | 32'h0001_0000, 4'b1111, "RNTI");
      write_refused(REG_DESC_PUSH, desc_word(0, 1, 40, 0), 4'b1111, "DESC_PUSH");
      foreach (ctrl_values[i]) write_refused(REG_CTRL, 32'(ctrl_values[i]), 4'b1111, "CTRL");
      write_refused(REG_CTRL, 32'hFFFF_FFF8, 4'b1111, "CTRL");

      // Nothing changed
      apb.read(REG_JOB_CFG, cfg, '1, 1'b0, "", 1'b1);
      for (int e = 0; e < RNTI_ENTRIES; e++)
        apb.read(rnti_addr(e), 32'(job.rnti[e]) & RNTI_MASK, '1, 1'b0, "", 1'b1);
      foreach (job.desc[i])
        apb.read(desc_addr(i), 32'(job.desc[i]) & DESC_MASK, '1, 1'b0, "", 1'b1);
      apb.read(desc_addr(job.desc.size()), 0, '1, 1'b0, "", 1'b1);
      apb.read(REG_IRQ_STATUS, 0, 32'(1 << IRQ_CONFIG_ERR_BIT), 1'b0, "", 1'b1);
      env.status(value);
      check(value[STATUS_BUSY] && queue_count_of(value) == job.desc.size(), $sformatf(
            "%s: still BUSY with the queue (STATUS %08h)", phase, value), 1'b1);

      // Readable and writable
      apb.read(REG_ID, BLOCK_ID, '1, 1'b0, "", 1'b1);
      for (int which = 0; which < 5; which++) apb.read_value(counter_addr(which), value);
      apb.read(REG_CTRL, 0, '1, 1'b0, "", 1'b1);
      apb.read(REG_DESC_PUSH, 0, '1, 1'b0, "", 1'b1);
      apb.write(REG_IRQ_ENABLE, 32'h6, 4'b1111, 1'b0, "", 1'b1);
      apb.read(REG_IRQ_ENABLE, 32'h6, '1, 1'b0, "", 1'b1);
      apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_JOB_DONE_BIT), 4'b1111, 1'b0, "", 1'b1);
      apb.write(REG_IRQ_STATUS, 32'h6, 4'b1111, 1'b0, "", 1'b1);
      check(checks_failed == errors, $sformatf(
            "%s: %0d locked writes refused with no effect, registers readable, IRQ registers writable",
            phase,
            36 + ctrl_values.size()
            ));
    endtask

    // ------------------------------------------------------------------------
    // reset_decode
    // ------------------------------------------------------------------------

    // Resets during a decode, with records held, and in the record stream,
    // each with traffic on all three ports. An APB access and a new stream's
    // first beat sit in the reset's last cycle, so both complete in the first
    // cycle after it, and a normal job follows.
    task automatic test_reset_decode();
      tb_job base = library_job("blind_lN");
      if (base == null) return;
      base.release_model();
      env.apb.idle_percent = 0;
      for (int variant = 0; variant < 6; variant++) reset_with_traffic(base, variant % 3, variant);
    endtask

    // Phase 0 resets early in the job, 1 with records held, 2 in the record
    // stream and 3 at a chosen number of cycles after the take.
    task automatic reset_with_traffic(tb_job base, int phase, int access,
                                      string next_case = "blind_l4", int reset_low = 0,
                                      int reset_high = 0);
      tb_job job = compose("job cut by reset", base, base.desc, env.l_max, 48);
      tb_job held = compose("held stream", base, base.desc, env.l_max, 48);
      tb_job next_job = library_job(next_case);
      int beats;
      int cycles = env.rng.range(3, 6);
      int mark;
      int kind = access % 3;
      bit held_aborted;
      bit aborted;
      bit err;
      bit done;
      logic [31:0] rdata;
      logic [31:0] value;
      longint unsigned reset_edge;
      longint unsigned access_edge;
      longint unsigned release_edge;
      string names[3] = '{"RNTI write", "START", "ID read"};

      held.llr = rotate(base.llr, CORESET_LLRS / 2);
      if (next_job == null) return;
      next_job.name = $sformatf("job after reset %0d", access);
      if (next_job.list_size > env.l_max) begin
        next_job.list_size = env.l_max;
        next_job.has_truth = 1'b0;
        hfs_model_set_cfg(next_job.handle, next_job.mode, next_job.list_size, next_job.budget);
      end

      // The job, the next stream and STATUS polling
      env.load_stream(job);
      start_loaded(job, beats);
      env.sink.ready_percent = phase == 2 ? 50 : 100;
      env.sink.hold = phase == 1;
      fork
        env.source.send(held.llr, held_aborted);
      join_none
      polling = 1'b1;
      fork
        poll_status();
      join_none
      case (phase)
        0: env.wait_cycles(env.rng.range(5, 500));
        1: begin
          while (!env.vif.m_axis_tvalid) @(posedge env.vif.clk);
          env.wait_cycles(env.rng.range(1, 300));
        end
        3: begin
          int offset = env.rng.range(reset_low, reset_high);
          while (env.vif.cycle < env.take_edge + longint'(offset)) @(posedge env.vif.clk);
        end
        default: begin
          int target = env.sink_mark + env.rng.range(1, beats - 1);
          while (env.sink.data.size() < target) @(posedge env.vif.clk);
        end
      endcase
      check(!env.vif.irq && env.source.active && env.source.taken == 0, $sformatf(
            "reset %0d comes in the job (phase %0d) with the next stream held", access, phase));
      info($sformatf(
           "reset %0d: %0d cycles, phase %0d, %0d of %0d record beats out, first access %s",
           access,
           cycles,
           phase,
           env.sink.data.size() - env.sink_mark,
           beats,
           names[kind]
           ));

      polling    = 1'b0;
      reset_edge = env.vif.cycle;
      fork
        env.reset(cycles);
        begin
          // A beat taken in the cycle before the reset is logged on its first
          // edge, so the count is taken one edge later.
          @(posedge env.vif.clk);
          mark = env.sink.data.size();
          while (env.source.active || poll_running) @(posedge env.vif.clk);
          fork
            begin
              env.source.hold_through_reset = 1'b1;
              env.source.send(next_job.llr, aborted);
              env.source.hold_through_reset = 1'b0;
            end
          join_none
          while (env.vif.cycle < reset_edge + longint'(cycles) - 1) @(posedge env.vif.clk);
          case (kind)
            0: env.apb.transfer(1'b1, rnti_addr(5), 32'h0001_0042, 4'b1111, rdata, err, done, 1'b1);
            1:
            env.apb.transfer(1'b1, REG_CTRL, 32'(1 << CTRL_START_BIT), 4'b1111, rdata, err, done,
                             1'b1);
            default: env.apb.transfer(1'b0, REG_ID, '0, 4'b0000, rdata, err, done, 1'b1);
          endcase
          access_edge = env.vif.cycle;
        end
      join
      env.sink.hold = 1'b0;
      env.sink.ready_percent = 100;
      release_edge = reset_edge + longint'(cycles);
      check(held_aborted, "the held stream was cut by the reset");
      while (env.source.taken == 0) @(posedge env.vif.clk);
      check(done && !err && access_edge == release_edge + 1 && (kind != 2 || rdata == BLOCK_ID),
            $sformatf(
            "%s completes in the first cycle after reset (edge %0d, release %0d, pslverr %0d)",
            names[kind],
            access_edge,
            release_edge,
            err
            ));
      check(env.source.first_edge == release_edge + 1, $sformatf(
            "input beat taken in the first cycle after reset (edge %0d, release %0d)",
            env.source.first_edge,
            release_edge
            ));

      // The empty job started in that cycle ends within 8 cycles
      if (kind == 1) begin
        while (env.vif.cycle < access_edge + 8) @(posedge env.vif.clk);
        env.apb.read(REG_IRQ_STATUS, 32'(1 << IRQ_JOB_DONE_BIT), 32'(1 << IRQ_JOB_DONE_BIT), 1'b0,
                     "empty job started in the first cycle after reset ends within 8 cycles");
        env.status(value);
        check(!value[STATUS_BUSY] && value[STATUS_RECEIVING] && !value[STATUS_LOADED], $sformatf(
              "empty job left the incoming stream alone (STATUS %08h)", value));
      end
      env.wait_cycles(12);
      check(env.sink.data.size() == mark && !env.vif.m_axis_tvalid, $sformatf(
            "no record beat after the reset (%0d beats, last taken at edge %0d, reset at %0d)",
            env.sink.data.size() - mark,
            env.sink.when.size() == 0 ? 0 : env.sink.when[env.sink.when.size()-1],
            reset_edge
            ));

      // Registers at reset values but for the first access
      while (env.source.active) @(posedge env.vif.clk);
      check(!aborted && env.source.taken == next_job.beats(), "stream after the reset taken whole");
      begin
        int errors = checks_failed;
        env.status(value);
        check(value == ((32'(next_job.cce_count()) << 8) | 32'(1 << STATUS_LOADED)), $sformatf(
              "STATUS after the reset holds only the new stream (%08h)", value), 1'b1);
        env.apb.read(REG_JOB_CFG, JOB_CFG_RESET, '1, 1'b0, "", 1'b1);
        env.apb.read(REG_IRQ_STATUS, kind == 1 ? 32'(1 << IRQ_JOB_DONE_BIT) : 0, '1, 1'b0, "",
                     1'b1);
        env.apb.read(REG_IRQ_ENABLE, 0, '1, 1'b0, "", 1'b1);
        for (int which = 0; which < 4; which++)
        env.apb.read(counter_addr(which), 0, '1, 1'b0, "", 1'b1);
        for (int e = 0; e < RNTI_ENTRIES; e++)
        env.apb.read(rnti_addr(e), kind == 0 && e == 5 ? 32'h0001_0042 : 0, '1, 1'b0, "", 1'b1);
        for (int i = 0; i < QUEUE_DEPTH; i++) env.apb.read(desc_addr(i), 0, '1, 1'b0, "", 1'b1);
        check(checks_failed == errors, $sformatf(
              "reset %0d: registers, queue and RNTI table at reset values but for the first access",
              access
              ));
      end
      env.apb.write(REG_IRQ_STATUS, 32'h7);

      // A normal job over the stream that came in next_job the reset
      beats = hfs_model_run(next_job.handle, env.l_max);
      env.configure(next_job);
      env.sink_mark = env.sink.data.size();
      env.start(next_job, 1'b0);
      env.take_edge = env.start_edge;
      env.wait_done(next_job);
      env.check_job(next_job, beats);
      next_job.release_model();
      job.release_model();
    endtask

    // ------------------------------------------------------------------------
    // CORESET store helpers
    // ------------------------------------------------------------------------

    // Records of a PDCCH job in a model job of its own, so a loaded case
    // keeps its handle and truth
    function beat_list_t model_beats(tb_job job);
      tb_job      copy = compose({job.name, " copy"}, job, job.desc, job.list_size, job.budget);
      beat_list_t beats;
      int         count;
      copy.build_model();
      count = hfs_model_run(copy.handle, env.l_max);
      for (int j = 0; j < count; j++) beats.push_back(hfs_model_beat(copy.handle, j));
      copy.release_model();
      return beats;
    endfunction

    function bit same_beats(beat_list_t a, beat_list_t b);
      if (a.size() != b.size()) return 1'b0;
      foreach (a[j]) if (a[j] !== b[j]) return 1'b0;
      return 1'b1;
    endfunction

    // Rows of 16 soft bits inside a descriptor's candidate whose negation
    // changes its record in the model. A candidate that starts or ends inside
    // a row counts only its own soft bits of that row. A few rows can lose
    // every f minimum along the way and leave the record as it was, so the
    // check asks for most rows rather than all.
    function void check_row_weight(tb_job job, int index, int minimum_percent);
      int         word = job.desc[index];
      int         start = LLRS_PER_CCE * (word & 'h1F);
      int         stop = start + LLRS_PER_CCE * ((word >> 8) & 'h1F);
      int         changed = 0;
      int         total = 0;
      tb_job      probe = compose("row probe", job, '{word}, job.list_size, 48);
      beat_list_t original = model_beats(probe);
      for (int row = start / ROW_LLRS; row * ROW_LLRS < stop; row++) begin
        int low = row * ROW_LLRS > start ? row * ROW_LLRS : start;
        int high = row * ROW_LLRS + ROW_LLRS < stop ? row * ROW_LLRS + ROW_LLRS : stop;
        probe.llr = job.llr;
        for (int i = low; i < high; i++) probe.llr[i] = job.llr[i] == -32 ? 31 : -job.llr[i];
        if (!same_beats(model_beats(probe), original)) changed++;
        total++;
      end
      check(changed * 100 >= minimum_percent * total, $sformatf(
            "%s: a negated row changes the record of descriptor %0d in %0d of %0d rows (at least %0d percent)",
            job.name,
            index,
            changed,
            total,
            minimum_percent
            ));
    endfunction

    // Committed case at the list size of this build
    function tb_job store_case(string name);
      tb_job job = library_job(name);
      if (job == null) return null;
      if (job.list_size > env.l_max) begin
        job.list_size = env.l_max;
        hfs_model_set_cfg(job.handle, job.mode, job.list_size, job.budget);
      end
      return job;
    endfunction

    // Identity map for descriptors inside the loaded CCEs, -1 past them
    function int_list_t loaded_map(tb_job job);
      int_list_t map;
      foreach (job.desc[i])
      map.push_back(
          ((job.desc[i] & 'h1F) + ((job.desc[i] >> 8) & 'h1F) <= job.cce_count()) ? i : -1);
      return map;
    endfunction

    // ------------------------------------------------------------------------
    // contention
    // ------------------------------------------------------------------------

    // Each follower is a found descriptor decoded right behind an N = 512
    // hypothesis with a clean DCI, so its rate recovery reads the store while
    // that decode reads the macros. The second pass holds the output now and
    // then, which moves the overlap.
    task automatic test_contention();
      string     names    [2] = '{"contention_al16", "contention_rep"};
      int_list_t followers[2];
      followers[0] = '{1, 2, 3};
      followers[1] = '{1, 3};
      foreach (names[n]) begin
        tb_job job = store_case(names[n]);
        if (job == null) continue;
        foreach (followers[n][k]) check_row_weight(job, followers[n][k], 90);
        for (int pass = 0; pass < 2; pass++) begin
          job.name = $sformatf("%s pass %0d", names[n], pass);
          env.source.gap_percent = pass == 0 ? 0 : 20;
          env.sink.ready_percent = pass == 0 ? 100 : 40;
          env.run_job(job, pass == 0 ? ORDER_BEFORE : ORDER_AFTER);
          if (pass == 0 && job.list_size == BOUND_LIST_SIZE)
            check(env.spacing_pairs > 0, $sformatf(
                  "%s: spacing of A = 140 records timed (%0d pairs)", job.name, env.spacing_pairs));
        end
        job.release_model();
      end
      env.sink.ready_percent = 100;
    endtask

    // ------------------------------------------------------------------------
    // stream_edges
    // ------------------------------------------------------------------------

    // Streams that end inside a row, on the last row and one beat past it,
    // each followed by a job over its last soft bits. The store image holds
    // what a row keeps from earlier streams, with the padding of a half row
    // taken as zero. The streams grow, so the last beat of each lands on soft
    // bits that the negated CORESET left behind.
    task automatic test_stream_edges();
      tb_job base = store_case("stream_edges");
      tb_job negated;
      int lengths[8] = '{1, 27, 81, 189, 405, 432, 433, 431};
      int image[CORESET_LLRS];

      if (base == null) return;
      env.sink.ready_percent = 100;
      env.source.gap_percent = 10;

      // The case with every soft bit negated, loaded and discarded
      negated = compose("negated CORESET", base, base.desc, base.list_size, 48);
      foreach (negated.llr[i]) negated.llr[i] = negated.llr[i] == -32 ? 31 : -negated.llr[i];
      discard_loaded(negated, image);

      foreach (lengths[n]) edge_stream(base, lengths[n], image);

      // DISCARD of a loaded CORESET, then a short stream and a job on it
      discard_loaded(negated, image);
      edge_stream(base, 27, image);
      base.release_model();
    endtask

    task automatic discard_loaded(tb_job job, ref int image[CORESET_LLRS]);
      logic [31:0] value;
      env.load_stream(job);
      env.apb.write(REG_CTRL, 32'(1 << CTRL_DISCARD_BIT), 4'b1111, 1'b0, {
                    "DISCARD of the ", job.name});
      env.status(value);
      check(!value[STATUS_LOADED] && cce_count_of(value) == 0 && env.vif.s_axis_tready, $sformatf(
            "%s: DISCARD clears LOADED and CCE_COUNT and opens the input (STATUS %08h)",
            job.name,
            value
            ));
      foreach (image[i]) image[i] = job.llr[i];
    endtask

    task automatic edge_stream(tb_job base, int beat_count, ref int image[CORESET_LLRS]);
      tb_job job = compose(
          $sformatf("stream of %0d beats", beat_count), base, base.desc, base.list_size, 48
      );
      tb_job stale;
      int length = LLRS_PER_BEAT * beat_count;
      int stored = length < CORESET_LLRS ? length : CORESET_LLRS;
      int beats;
      bit too_long = beat_count > MAX_BEATS;
      logic [31:0] value;

      // Soft bits past the store are the opposite full-scale values of the
      // ones they would overwrite from row 0, because random ones can leave
      // every record unchanged and fail the check of the dropped beat below
      job.llr.delete();
      for (int i = 0; i < length; i++) begin
        if (i >= CORESET_LLRS) job.llr.push_back(job.llr[i-CORESET_LLRS] < 0 ? 31 : -32);
        else job.llr.push_back(i < base.llr.size() ? base.llr[i] : env.rng.range(-32, 31));
      end

      // The last beat must show in the records when it reads a whole CCE
      if (!too_long && length % LLRS_PER_CCE == 0) begin
        stale = compose("stale last beat", job, job.desc, job.list_size, 48);
        for (int i = length - LLRS_PER_BEAT; i < length; i++) stale.llr[i] = image[i];
        check(!same_beats(model_beats(job), model_beats(stale)), $sformatf(
              "%s: the model's records change when the last beat keeps the store's old soft bits",
              job.name
              ));
      end

      // A dropped beat written over row 0 must show in the records
      if (too_long) begin
        stale = compose("wrapped beat", job, job.desc, job.list_size, 48);
        while (stale.llr.size() > CORESET_LLRS) void'(stale.llr.pop_back());
        for (int i = 0; i < LLRS_PER_BEAT; i++) stale.llr[i] = job.llr[CORESET_LLRS+i];
        check(!same_beats(model_beats(job), model_beats(stale)), $sformatf(
              "%s: the model's records change when the dropped beat lands on row 0", job.name));
      end

      // Stream
      env.apb.write(REG_IRQ_STATUS, 32'h7);
      env.source.gap_percent = beat_count % 2 == 1 ? 10 : 0;
      env.send_stream(job);
      env.status(value);
      check(value[STATUS_LOADED] && !value[STATUS_RECEIVING] && cce_count_of(value
            ) == job.cce_count(), $sformatf(
            "%s: LOADED, CCE_COUNT %0d (STATUS %08h)", job.name, job.cce_count(), value));
      env.apb.read(REG_IRQ_STATUS, 32'(too_long) << IRQ_STREAM_ERR_BIT, '1, 1'b0, $sformatf(
                   "%s: STREAM_ERR %0d", job.name, too_long));
      env.apb.write(REG_IRQ_STATUS, 32'h7);
      for (int i = 0; i < stored; i++) image[i] = job.llr[i];
      for (int i = stored; i < CORESET_LLRS && i % ROW_LLRS != 0; i++) image[i] = 0;

      // Job over it, against the model, the scan rules and the truth of the case
      start_loaded(job, beats);
      env.wait_done(job);
      env.check_job(job, beats);
      expect_records(job.name, scan_records(job, job.budget));
      if (job.cce_count() != 0) check_truth_map(job, base, loaded_map(job));
      job.release_model();
    endtask

    // ------------------------------------------------------------------------
    // reset_edges
    // ------------------------------------------------------------------------

    // A reset in a CORESET stream and resets in a decode whose follower's
    // rate recovery reads the store, each with an APB access and a stream
    // beat in the first cycle after it, then a job over the new stream.
    task automatic test_reset_edges();
      tb_job        edges = store_case("stream_edges");
      tb_job        leader = store_case("contention_al16");
      tb_job        cut;
      tb_job        next;
      tb_job        stale;
      int           cut_after;
      bit           aborted;
      logic  [31:0] value;

      if (edges == null || leader == null) return;
      env.apb.idle_percent = 0;

      // Row 0 of the new stream must show in its records, against what the
      // store held before each reset
      cut = compose("turned CORESET", edges, edges.desc, edges.list_size, 48);
      cut.llr = rotate(edges.llr, CORESET_LLRS / 2);
      stale = compose("stale first row", edges, edges.desc, edges.list_size, 48);
      for (int i = 0; i < ROW_LLRS; i++) stale.llr[i] = cut.llr[i];
      check(!same_beats(model_beats(edges), model_beats(stale)),
            "the model's records of stream_edges change when row 0 keeps the cut stream");
      stale.llr = edges.llr;
      for (int i = 0; i < ROW_LLRS; i++) stale.llr[i] = leader.llr[i];
      check(!same_beats(model_beats(edges), model_beats(stale)),
            "the model's records of stream_edges change when row 0 keeps contention_al16");

      // Reset in mid-stream
      env.source.gap_percent = 0;
      cut_after = env.rng.range(2, cut.beats() - 2);
      fork
        env.source.send(cut.llr, aborted);
      join_none
      while (env.source.taken < cut_after) @(posedge env.vif.clk);
      env.status(value);
      check(value[STATUS_RECEIVING], $sformatf("RECEIVING in the cut stream (STATUS %08h)", value));
      next = compose("stream after a reset in a stream", edges, edges.desc, edges.list_size, 48);
      first_cycle_reset(next);
      check_truth_map(next, edges, loaded_map(next));

      // Resets 600 to 1000 cycles after the take, while the first N = 512
      // decode runs, one for each kind of first access
      for (int variant = 0; variant < 3; variant++)
        reset_with_traffic(leader, 3, variant, "stream_edges", 600, 1000);
      edges.release_model();
      leader.release_model();
    endtask

    // ------------------------------------------------------------------------
    // holdoff
    // ------------------------------------------------------------------------

    // FOUND records of different sizes decoded while the output is held for
    // thousands of cycles, then random ready with long hold-offs.
    task automatic test_holdoff();
      tb_job        truth = library_job("blind_lN");
      tb_job        job;
      int           map                             [$];
      int           picks                           [$];
      int           beats;
      int           hold = 6000;
      logic  [31:0] value;

      if (truth == null) return;
      void'($value$plusargs("hold=%d", hold));
      if (env.l_max < truth.list_size) begin
        truth.list_size = env.l_max;
        hfs_model_set_cfg(truth.handle, truth.mode, truth.list_size, truth.budget);
      end

      // The case as committed, in reverse and interleaved by size
      for (int pass = 0; pass < 3; pass++) begin
        map.delete();
        case (pass)
          0: for (int i = 0; i < truth.desc.size(); i++) map.push_back(i);
          1: for (int i = truth.desc.size() - 1; i >= 0; i--) map.push_back(i);
          default: begin
            picks = '{6, 0, 8, 2, 1, 3, 9, 13, 18, 6, 4, 2, 0, 1};
            foreach (picks[i]) map.push_back(picks[i]);
          end
        endcase
        job           = new($sformatf("held output, order %0d", pass));
        job.list_size = truth.list_size;
        job.budget    = 48;
        job.rnti      = truth.rnti;
        job.llr       = truth.llr;
        foreach (map[i]) job.desc.push_back(truth.desc[map[i]]);
        env.load_stream(job);
        start_loaded(job, beats);
        env.sink.hold = 1'b1;
        env.wait_cycles(hold);
        env.status(value);
        check(value[STATUS_BUSY] && env.vif.m_axis_tvalid && env.sink.data.size() == env.sink_mark,
              $sformatf(
              "%s: after %0d held cycles BUSY, a beat waiting, none taken (STATUS %08h)",
              job.name,
              hold,
              value
              ));
        env.apb.read_value(REG_CNT_DECODED, value);
        info($sformatf("%s: %0d hypotheses issued while the output was held", job.name, value));
        check(value >= 2, $sformatf(
              "%s: several hypotheses decoded behind the held output", job.name));
        env.sink.hold            = 1'b0;
        env.sink.ready_percent   = pass == 2 ? 10 : 30;
        env.sink.holdoff_percent = 2;
        env.sink.holdoff_min     = 500;
        env.sink.holdoff_max     = 4000;
        env.wait_done(job);
        env.check_job(job, beats);
        check_truth_map(job, truth, map);
        check(env.sink.stability_errors == 0, {job.name, ": output beats held stable"});
        env.sink.ready_percent   = 100;
        env.sink.holdoff_percent = 0;
        job.release_model();
      end
      truth.release_model();
    endtask

    // ------------------------------------------------------------------------
    // noise_l8
    // ------------------------------------------------------------------------

    // Noise-only CORESETs at the largest list size, 48 hypotheses each, with
    // every RNTI entry enabled: no record may be FOUND.
    task automatic test_noise();
      int jobs = 3;
      void'($value$plusargs("jobs=%d", jobs));
      for (int n = 0; n < jobs; n++) begin
        tb_job job = new($sformatf("noise CORESET %0d", n));
        int    levels[5] = '{1, 2, 4, 8, 16};
        int    profile = (n + env.rng.range(0, 3)) % 4;
        int    found = 0;
        int    model_found = 0;
        int    beats;
        job.list_size = env.l_max;
        job.budget    = 48;
        for (int e = 0; e < RNTI_ENTRIES; e++)
        job.rnti[e] = int'(env.rng.next() & 'hFFFF) | 'h10000;
        job.rnti[7] = job.rnti[6];
        for (int i = 0; i < CORESET_LLRS; i++) begin
          case (profile)
            0: job.llr.push_back(env.rng.range(-32, 31));
            1: job.llr.push_back(env.rng.range(-3, 3));
            2: job.llr.push_back(env.rng.chance(50) ? -32 : 31);
            default: job.llr.push_back(env.rng.range(-12, 12));
          endcase
        end
        // Odd jobs give each hypothesis all four lists, so its mask holds 32 entries
        for (int i = 0; i < QUEUE_DEPTH; i++) begin
          int level = levels[i%5];
          int first = level * env.rng.range(0, CCE_DEPTH / level - 1);
          int top = LLRS_PER_CCE * level - CRC_W < A_MAX ? LLRS_PER_CCE * level - CRC_W : A_MAX;
          int word = desc_word(first, level, env.rng.range(A_MIN, top), i % RNTI_LISTS);
          if (n % 2 == 1 && i % RNTI_LISTS != 0)
            word = (job.desc[i-1] & int'(DESC_KEY_MASK)) | ((i % RNTI_LISTS) << 24);
          job.desc.push_back(word);
        end
        info($sformatf("%s: LLR profile %0d, L %0d", job.name, profile, job.list_size));
        env.run_job(job, ORDER_BEFORE);
        beats = hfs_model_run(job.handle, env.l_max);
        for (int j = 0; j < beats;) begin
          logic [63:0] header = hfs_model_beat(job.handle, j);
          if (header[7:6] == 2'd0) model_found++;
          j += record_beats(header);
        end
        for (int j = env.sink_mark; j < env.sink.data.size(); j += record_beats(env.sink.data[j]))
        if (env.sink.data[j][7:6] == 2'd0) found++;
        check(found == 0 && model_found == 0 && hfs_model_cnt(job.handle, 0
              ) > (n % 2 == 1 ? 10 : 40), $sformatf(
              "%s: %0d hypotheses, no FOUND record (DUT %0d, model %0d)",
              job.name,
              hfs_model_cnt(
                  job.handle, 0
              ),
              found,
              model_found
              ));
        job.release_model();
      end
    endtask
  endclass

endpackage
