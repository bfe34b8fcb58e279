// ----------------------------------------------------------------------------
// hfs_tb_edge_pkg.sv : tied-path, last-CCE and job-end tests
// ----------------------------------------------------------------------------

package hfs_tb_edge_pkg;

  import hfs_pkg::*;
  import hfs_model_dpi_pkg::*;
  import hfs_tb_pkg::*;
  import hfs_tb_directed_pkg::*;
  import hfs_tb_corner_pkg::*;
  import hfs_tb_control_pkg::*;

  // ==========================================================================
  // Bench-side block encoder
  // ==========================================================================

  // Rate-matched code bits of a DCI, with the RNTI on its last 16 CRC bits,
  // or of a PBCH block, whose CRC is not masked. The tables come from the
  // model as in encode_dci.
  function automatic int_list_t encode_block(int payload, int e, bit pbch, int rnti, int bits[$]);
    int        n = 1 << hfs_model_code(payload, e, int'(pbch));
    int        mode = hfs_model_code_rm_mode();
    int        crc = hfs_model_code_crc_init();
    int        block                                           [K_MAX];
    int        word                                            [N_MAX];
    int        placed = 0;
    int_list_t code_bits;

    // CRC and mask
    for (int i = 0; i < payload; i++) begin
      block[i] = bits[i];
      if (bits[i] != 0) crc ^= hfs_model_crc_row(payload + CRC_W - 1 - i);
    end
    for (int j = 0; j < CRC_W; j++) begin
      int mask = (j >= 8 && !pbch) ? (rnti >> (RNTI_W - 1 - (j - 8))) & 1 : 0;
      block[payload+j] = ((crc >> (CRC_W - 1 - j)) & 1) ^ mask;
    end

    // Information positions
    for (int p = 0; p < n; p++) begin
      word[p] = 0;
      if (hfs_model_code_frozen(p) == 0) begin
        if (placed < payload + CRC_W) word[p] = block[hfs_model_code_pi(placed)];
        placed++;
      end
    end
    if (placed != payload + CRC_W) return code_bits;

    // Polar transform
    for (int span = 1; span < n; span *= 2) begin
      for (int i = 0; i < n; i += 2 * span) begin
        for (int j = i; j < i + span; j++) word[j] ^= word[j+span];
      end
    end

    // Sub-block interleaver and bit selection
    for (int k = 0; k < e; k++) begin
      int m = mode == int'(RM_REPETITION) ? k % n : mode == int'(RM_PUNCTURING) ? k + n - e : k;
      int width = n / SUBBLOCKS;
      code_bits.push_back(word[SUBBLOCK_PATTERN[m/width]*width+m%width]);
    end
    return code_bits;
  endfunction

  // Largest payload of a level
  function automatic int top_payload(int level);
    int top = LLRS_PER_CCE * level - CRC_W;
    return top < A_MAX ? top : A_MAX;
  endfunction

  // RNTI change that cancels the last 16 CRC bits of a flip of payload bit i
  function automatic int flip_rnti(int payload, int i);
    return hfs_model_crc_row(payload + CRC_W - 1 - i) & 'hFFFF;
  endfunction

  // ==========================================================================
  // Tied paths, last CCEs and trailing members
  // ==========================================================================

  localparam int COSET_WORDS = 4;

  // Two or four codewords that agree on every soft bit the candidate keeps.
  // Word w is the base word with payload bit flip[0] flipped when w is odd
  // and flip[1] when w is 2 or 3, each under its own RNTI, so all of them
  // pass the CRC and decode with a metric of zero.
  class tb_coset;
    int first;
    int level;
    int payload;
    bit pbch;
    int words;
    int flip    [          2];
    int bits    [COSET_WORDS] [$];
    int rnti    [COSET_WORDS];
    int entry   [COSET_WORDS];
    int erased;
  endclass

  typedef tb_coset coset_list_t[$];

  class tb_edge extends tb_control;
    coset_list_t cosets;
    int          desc_coset  [           $];
    int          desc_list   [           $];
    bit          used_entry  [RNTI_ENTRIES];
    bit          stall_armed;

    function new(tb_env environment);
      super.new(environment);
    endfunction

    task automatic run(string name, string job_path);
      env.apply_pins();
      case (name)
        "tied_paths", "cce_edges", "tail_members": begin
          watch_tlast();
          if (name == "tied_paths") test_tied_paths();
          else if (name == "tail_members") test_tail_members();
          else test_cce_edges();
          tlast_watch = 1'b0;
          check(tlast_errors == 0, $sformatf(
                "m_axis_tlast low whenever m_axis_tvalid is low (%0d cycles high)", tlast_errors));
        end
        default: super.run(name, job_path);
      endcase
    endtask

    // ------------------------------------------------------------------------
    // tied_paths
    // ------------------------------------------------------------------------

    // One job at every list size over a CORESET of erased codeword sets, an
    // all-zero level-16 candidate and a level-1 candidate of soft bits -1, 0
    // and +1, then a PBCH job whose two MIBs tie. Each set's words reach the
    // end of the decode with equal metrics, so the tie rules of the prune
    // and of the final selection decide which records are FOUND.
    task automatic test_tied_paths();
      env.source.gap_percent = 10;
      env.apb.idle_percent   = 10;
      for (int list_size = 1; list_size <= env.l_max; list_size++) begin
        env.sink.ready_percent = list_size % 2 == 0 ? 100 : 50;
        tied_job(list_size);
        tied_pbch_job(list_size);
      end

      expect_hit("two payloads FOUND from one decode");
      if (env.l_max >= COSET_WORDS) expect_hit("four payloads FOUND from one decode");
      if (env.l_max >= 2) begin
        expect_hit("tie of two passing paths in one list");
        expect_hit("tie of two passing MIBs");
        expect_hit($sformatf("tie of two passing paths in one list at L = %0d", env.l_max));
      end
    endtask

    // Entry of a list not yet used by this job, enabled with the value
    function int claim_entry(tb_job job, int list, int value);
      int slot = env.rng.range(0, RNTI_PER_LIST - 1);
      for (int k = 0; k < RNTI_PER_LIST; k++) begin
        int entry = RNTI_PER_LIST * list + (slot + k) % RNTI_PER_LIST;
        if (!used_entry[entry]) begin
          used_entry[entry] = 1'b1;
          job.rnti[entry]   = (value & 'hFFFF) | 'h10000;
          return entry;
        end
      end
      return -1;
    endfunction

    // Payload bits ordered by the number of code bits their flip changes
    function int_list_t light_flips(int payload, int e, bit pbch);
      int_list_t order;
      int_list_t weight;
      int_list_t zero;
      int_list_t base;
      for (int i = 0; i < payload; i++) zero.push_back(0);
      base = encode_block(payload, e, pbch, 0, zero);
      for (int i = 0; i < payload; i++) begin
        int_list_t flipped = zero;
        int_list_t code_bits;
        int        count = 0;
        int        at = 0;
        if (!pbch && flip_rnti(payload, i) == 0) continue;
        flipped[i] = 1;
        code_bits  = encode_block(payload, e, pbch, pbch ? 0 : flip_rnti(payload, i), flipped);
        foreach (code_bits[k]) if (code_bits[k] != base[k]) count++;
        while (at < weight.size() && weight[at] <= count) at++;
        order.insert(at, i);
        weight.insert(at, count);
      end
      return order;
    endfunction

    // Words of a set from its base payload, base RNTI and flips
    function void fill_coset(tb_coset item, int base_bits[$], int base_rnti);
      for (int w = 0; w < item.words; w++) begin
        item.bits[w] = base_bits;
        item.rnti[w] = base_rnti;
        if (w % 2 == 1) begin
          item.bits[w][item.flip[0]] ^= 1;
          item.rnti[w] ^= item.pbch ? 0 : flip_rnti(item.payload, item.flip[0]);
        end
        if (w >= 2) begin
          item.bits[w][item.flip[1]] ^= 1;
          item.rnti[w] ^= flip_rnti(item.payload, item.flip[1]);
        end
      end
    endfunction

    // Soft bits of a set: zero where the words differ, the common sign elsewhere
    function void write_coset(tb_job job, tb_coset item);
      int        e = item.pbch ? PBCH_E : LLRS_PER_CCE * item.level;
      int        offset = item.pbch ? 0 : LLRS_PER_CCE * item.first;
      bit        full = env.rng.chance(50);
      int_list_t code_bits                                          [COSET_WORDS];
      for (int w = 0; w < item.words; w++)
      code_bits[w] = encode_block(item.payload, e, item.pbch, item.rnti[w], item.bits[w]);
      item.erased = 0;
      for (int k = 0; k < e; k++) begin
        bit differ = 1'b0;
        int magnitude = full ? 31 : env.rng.range(1, 31);
        for (int w = 1; w < item.words; w++) if (code_bits[w][k] != code_bits[0][k]) differ = 1'b1;
        if (differ) item.erased++;
        job.llr[offset+k] = differ ? 0 : code_bits[0][k] != 0 ? -magnitude : magnitude;
      end
    endfunction

    // Model decode of one candidate of the job. Returns the number of words
    // of the set that some live path carries with metric zero and with the
    // word's entry in its mask, and the number of passing paths that share
    // the lowest metric among those whose mask meets list_mask.
    function int model_words(tb_job job, tb_coset item, int list_size, int list_mask,
                             output int tied);
      int e = item.pbch ? PBCH_E : LLRS_PER_CCE * item.level;
      int n = hfs_model_code(item.payload, e, int'(item.pbch));
      int rnti_set = 0;
      int best = 'h10000;
      int reached = 0;
      tied = 0;
      if (n < 0) return 0;
      for (int entry = 0; entry < RNTI_ENTRIES; entry++)
      if (((job.rnti[entry] >> RNTI_ENABLE_BIT) & 1) != 0) rnti_set |= 1 << entry;
      hfs_model_rate(job.handle, item.first, item.level, item.payload, int'(item.pbch));
      for (int p = 0; p < (1 << n); p++) hfs_model_chan_set(p, hfs_model_rate_llr(p));
      void'(hfs_model_code(item.payload, e, int'(item.pbch)));
      hfs_model_decode(job.handle, list_size, item.pbch ? 1 : rnti_set, int'(item.pbch));

      for (int w = 0; w < item.words; w++) begin
        bit carried = 1'b0;
        for (int lane = 0; lane < list_size; lane++) begin
          bit same = hfs_model_out_live(lane) != 0 && hfs_model_out_metric(lane) == 0;
          for (int i = 0; same && i < item.payload; i++)
          if (hfs_model_out_bit(lane, i) != item.bits[w][i]) same = 1'b0;
          if (same && (item.pbch || ((hfs_model_out_mask(lane) >> item.entry[w]) & 1) != 0))
            carried = 1'b1;
        end
        if (carried) reached++;
      end

      for (int lane = 0; lane < list_size; lane++) begin
        int metric = hfs_model_out_metric(lane);
        if (hfs_model_out_live(lane) == 0 || (hfs_model_out_mask(lane) & list_mask) == 0) continue;
        if (metric < best) begin
          best = metric;
          tied = 1;
        end else if (metric == best) tied++;
      end
      return reached;
    endfunction

    // A set of words at a candidate, with its RNTIs placed in the lists
    // given for each word. The flips are taken lightest first, and the
    // first choice whose words all survive a decode in the model is kept,
    // at the job's list size or, below the word count, at the largest. A
    // payload size that gives no such choice is drawn again.
    function tb_coset place_coset(tb_job job, int first, int level, int low, int high, bit pbch,
                                  int words, int word_lists[COSET_WORDS][$]);
      tb_coset item = new();
      int      e = pbch ? PBCH_E : LLRS_PER_CCE * level;
      int      probe_size = job.list_size >= words ? job.list_size : env.l_max;
      int      best_tries = words == 2 ? 20 : 30;
      bit      placed = 1'b0;
      item.first = first;
      item.level = level;
      item.pbch  = pbch;
      item.words = words;

      for (int draw = 0; draw < 4 && !placed; draw++) begin
        int_list_t flips;
        int_list_t base_bits;
        int        base_rnti = int'(env.rng.next() & 'hFFFF);
        int        tries = 0;
        item.payload = env.rng.range(low, high);
        flips = light_flips(item.payload, e, pbch);
        for (int i = 0; i < item.payload; i++) base_bits.push_back(env.rng.range(0, 1));
        check(flips.size() >= 2, $sformatf(
              "%s: %0d usable flips for A %0d at level %0d",
              job.name,
              flips.size(),
              item.payload,
              level
              ), 1'b1);

        for (int a = 0; a < flips.size() && !placed && tries < best_tries; a++) begin
          for (
              int b = words == 2 ? a : a + 1; b < flips.size() && !placed && tries < best_tries; b++
          ) begin
            tb_job     probe;
            int        tied;
            int_list_t none;
            if (words == 2 && b != a) break;
            item.flip[0] = flips[a];
            item.flip[1] = flips[b];
            fill_coset(item, base_bits, base_rnti);
            if (!pbch && !distinct_rntis(job, item)) continue;
            write_coset(job, item);
            tries++;
            probe = compose("coset probe", job, none, probe_size, 48);
            probe.mode = pbch ? 1 : 0;
            foreach (probe.rnti[entry]) probe.rnti[entry] = 0;
            for (int w = 0; w < words; w++) begin
              item.entry[w] = w;
              probe.rnti[w] = item.rnti[w] | 'h10000;
            end
            probe.build_model();
            if (model_words(probe, item, probe_size, 0, tied) == words) placed = 1'b1;
            probe.release_model();
          end
        end
      end

      // Entries of the words in their lists
      if (!pbch) begin
        for (int w = 0; w < words; w++) begin
          item.entry[w] = -1;
          foreach (word_lists[w][k]) begin
            int entry = claim_entry(job, word_lists[w][k], item.rnti[w]);
            if (item.entry[w] < 0) item.entry[w] = entry;
          end
        end
      end
      info($sformatf(
           "%s: %0d words at CCE %0d level %0d A %0d, flips %0d and %0d, %0d soft bits erased%s",
           job.name,
           words,
           first,
           level,
           item.payload,
           item.flip[0],
           item.flip[1],
           item.erased,
           placed ? $sformatf(
               ", all survive at L = %0d in the model", probe_size
           ) : ""
           ));
      return item;
    endfunction

    // RNTIs of a set differ from each other and from every entry in use
    function bit distinct_rntis(tb_job job, tb_coset item);
      for (int w = 0; w < item.words; w++) begin
        for (int v = 0; v < w; v++) if (item.rnti[v] == item.rnti[w]) return 1'b0;
        for (int entry = 0; entry < RNTI_ENTRIES; entry++)
        if (used_entry[entry] && (job.rnti[entry] & 'hFFFF) == item.rnti[w]) return 1'b0;
      end
      return 1'b1;
    endfunction

    task automatic tied_job(int list_size);
      tb_job job = new($sformatf("tied paths at L = %0d", list_size));
      int word_lists[COSET_WORDS][$];
      int order[$];
      int words[$];
      int cosets_of[$];
      int lists[$];

      job.list_size = list_size;
      job.budget    = QUEUE_DEPTH;
      cosets.delete();
      desc_coset.delete();
      desc_list.delete();
      foreach (used_entry[entry]) used_entry[entry] = 1'b0;
      for (int entry = 0; entry < RNTI_ENTRIES; entry++) job.rnti[entry] = 0;
      for (int i = 0; i < CORESET_LLRS; i++) job.llr.push_back(env.rng.range(-32, 31));

      // Four words at level 8, one in each list
      foreach (word_lists[w]) word_lists[w] = '{w};
      cosets.push_back(place_coset(job, 0, 8, A_MIN, A_MAX, 1'b0, 4, word_lists));

      // Two words at level 4, both in list 0 and each in one more list
      word_lists[0] = '{0, 1};
      word_lists[1] = '{2, 0};
      cosets.push_back(place_coset(
                       job, 8, 4, env.rng.chance(50) ? A_MAX : A_MIN, A_MAX, 1'b0, 2, word_lists));

      // Two words at level 2 and at level 1
      word_lists[0] = '{3};
      word_lists[1] = '{1};
      cosets.push_back(place_coset(job, 12, 2, A_MIN, top_payload(2), 1'b0, 2, word_lists));
      word_lists[0] = '{2};
      word_lists[1] = '{0, 3};
      cosets.push_back(place_coset(job, 14, 1, A_MIN, top_payload(1), 1'b0, 2, word_lists));

      // Soft bits -1, 0 and +1 on CCE 15, zero from CCE 16 on
      for (int k = 0; k < LLRS_PER_CCE; k++) job.llr[LLRS_PER_CCE*15+k] = env.rng.range(-1, 1);
      for (int i = LLRS_PER_CCE * 16; i < CORESET_LLRS; i++) job.llr[i] = 0;

      // A few more entries with values of their own
      for (int list = 0; list < RNTI_LISTS; list++) begin
        int value = int'(env.rng.next() & 'hFFFF);
        bit clash = 1'b0;
        for (int entry = 0; entry < RNTI_ENTRIES; entry++)
        if (used_entry[entry] && (job.rnti[entry] & 'hFFFF) == value) clash = 1'b1;
        if (!clash) void'(claim_entry(job, list, value));
      end

      // Members of every set through every list, in a random order
      foreach (cosets[c]) begin
        for (int list = 0; list < RNTI_LISTS; list++) begin
          words.push_back(desc_word(cosets[c].first, cosets[c].level, cosets[c].payload, list));
          cosets_of.push_back(c);
          lists.push_back(list);
        end
      end
      words.push_back(desc_word(15, 1, env.rng.range(A_MIN, top_payload(1)), env.rng.range(0, 3)));
      words.push_back(desc_word(16, 16, env.rng.range(A_MIN, A_MAX), env.rng.range(0, 3)));
      words.push_back(desc_word(24, 8, env.rng.range(A_MIN, A_MAX), env.rng.range(0, 3)));
      words.push_back(desc_word(12, 4, env.rng.range(A_MIN, A_MAX), env.rng.range(0, 3)));
      words.push_back(desc_word(0, 16, cosets[0].payload, env.rng.range(0, 3)));
      repeat (5) begin
        cosets_of.push_back(-1);
        lists.push_back(-1);
      end
      foreach (words[i]) order.push_back(i);
      for (int i = order.size() - 1; i > 0; i--) begin
        int j = env.rng.range(0, i);
        int keep = order[i];
        order[i] = order[j];
        order[j] = keep;
      end
      foreach (order[i]) begin
        job.desc.push_back(words[order[i]]);
        desc_coset.push_back(cosets_of[order[i]]);
        desc_list.push_back(lists[order[i]]);
      end

      info($sformatf("%s: %0d descriptors", job.name, job.desc.size()));
      env.run_job(job, order_e'(env.rng.range(0, 2)));
      expect_records(job.name, scan_records(job, job.budget));
      coset_truth(job);
      job.release_model();
    endtask

    // A FOUND record of a set carries one of its words whose RNTI sits in
    // the descriptor's list, with metric zero. A list holding none of the
    // words gives no FOUND record.
    function void coset_truth(tb_job job);
      int j = env.sink_mark;
      int bad = 0;
      int checked = 0;
      int found_word[$];
      int found_list[$];
      foreach (cosets[c]) begin
        found_word.push_back(0);
        found_list.push_back(0);
      end

      while (j < env.sink.data.size()) begin
        logic [63:0] header = env.sink.data[j];
        int length = record_beats(header);
        int index = int'(header[5:0]);
        int c = index < desc_coset.size() ? desc_coset[index] : -1;
        if (c >= 0) begin
          tb_coset item = cosets[c];
          int      list = desc_list[index];
          int      match = -1;
          int      holders = 0;
          bit      ok = 1'b1;
          for (int w = 0; w < item.words; w++)
          for (int k = 0; k < RNTI_PER_LIST; k++)
          if ((job.rnti[RNTI_PER_LIST*list+k] & 'h1FFFF) == (item.rnti[w] | 'h10000)) holders++;
          if (header[7:6] == 2'd0) begin
            int entry = RNTI_PER_LIST * list + int'(header[18:16]);
            for (int w = 0; w < item.words && match < 0; w++) begin
              bit same = (job.rnti[entry] & 'hFFFF) == item.rnti[w];
              for (int i = 0; same && i < item.payload; i++)
              if (j + 1 + i / 64 >= env.sink.data.size()
                  || int'(env.sink.data[j+1+i/64][i%64]) != item.bits[w][i])
                same = 1'b0;
              if (same) match = w;
            end
            ok = match >= 0 && header[63:48] == 16'd0;
            if (ok) begin
              found_word[c] |= 1 << match;
              found_list[c] |= 1 << list;
            end
          end
          if (!ok) begin
            bad++;
            check(1'b0, $sformatf(
                  "%s: descriptor %0d of the set at CCE %0d (list %0d, %0d words there), record %s",
                  job.name,
                  index,
                  item.first,
                  list,
                  holders,
                  header_text(
                      header
                  )
                  ));
          end
          checked++;
        end
        j += length;
      end
      check(bad == 0 && checked > 0, $sformatf(
            "%s: %0d records of erased word sets carry a word of their list at metric zero",
            job.name,
            checked
            ));

      // Corners reached
      foreach (cosets[c]) begin
        int count = $countones(found_word[c]);
        if (count >= 2) hit("two payloads FOUND from one decode");
        if (count == COSET_WORDS) hit("four payloads FOUND from one decode");
      end

      // List 0 holds both words of the level-4 set. When each is FOUND
      // through a list of its own, both end with metric zero, so list 0 is
      // decided by the lane order alone.
      if (cosets.size() > 1 && found_word[1] == 3 && found_list[1][0]) begin
        hit("tie of two passing paths in one list");
        hit($sformatf("tie of two passing paths in one list at L = %0d", job.list_size));
      end
    endfunction

    // PBCH block of two MIBs that differ in one payload bit, each a valid
    // codeword, with the soft bits where they differ set to zero
    task automatic tied_pbch_job(int list_size);
      tb_job   job = new($sformatf("tied MIBs at L = %0d", list_size));
      int      word_lists                                              [COSET_WORDS][$];
      tb_coset item;
      int      tied;
      int      reached;
      int      j;

      job.mode      = 1;
      job.list_size = list_size;
      job.budget    = QUEUE_DEPTH;
      for (int entry = 0; entry < RNTI_ENTRIES; entry++) job.rnti[entry] = 0;
      for (int i = 0; i < LLRS_PER_CCE * env.rng.range(PBCH_CCES, CCE_DEPTH); i++)
        job.llr.push_back(env.rng.range(-32, 31));
      foreach (word_lists[w]) word_lists[w].delete();
      item = place_coset(job, 0, PBCH_CCES, PBCH_A, PBCH_A, 1'b1, 2, word_lists);

      job.build_model();
      reached = model_words(job, item, list_size, 1, tied);
      if (reached == 2 && tied >= 2) hit("tie of two passing MIBs");
      env.run_job(job, order_e'(env.rng.range(0, 2)));

      // FOUND carries one of the two MIBs at metric zero
      j = env.sink_mark;
      if (j < env.sink.data.size() && env.sink.data[j][7:6] == 2'd0) begin
        logic [63:0] header = env.sink.data[j];
        bit          ok = 1'b0;
        for (int w = 0; w < 2; w++) begin
          bit same = j + 1 < env.sink.data.size();
          for (int i = 0; same && i < PBCH_A; i++)
          if (int'(env.sink.data[j+1][i]) != item.bits[w][i]) same = 1'b0;
          if (same) ok = 1'b1;
        end
        check(ok && header[63:48] == 16'd0, $sformatf(
              "%s: FOUND record carries one of the two MIBs at metric zero (%s)",
              job.name,
              header_text(
                  header
              )
              ));
      end
      job.release_model();
    endtask

    // ------------------------------------------------------------------------
    // tail_members
    // ------------------------------------------------------------------------

    // The last queue entries are further members of the first hypothesis,
    // so their records leave with its first member and the scan passes them
    // with no record of their own. The job's last record is a short one
    // ahead of them (an INVALID descriptor or a noise decode that stops
    // early), and the job must still end within 8 cycles of it.
    task automatic test_tail_members();
      tb_job base = library_job("blind_lN");
      int    tails[4] = '{0, 1, 8, QUEUE_DEPTH - 2};
      if (base == null) return;
      base.release_model();
      env.sink.ready_percent = 100;
      env.source.gap_percent = 0;
      for (int kind = 0; kind < 2; kind++) foreach (tails[t]) tail_job(base, kind, tails[t]);
      expect_hit("INVALID record ahead of 46 trailing members");
      expect_hit("early-stopped record ahead of 46 trailing members");
    endtask

    task automatic tail_job(tb_job base, int kind, int tail);
      string kinds[2] = '{"INVALID", "early-stopped"};
      int    words[$] = '{desc_word(0, 1, 23, 0)};
      tb_job job;
      int    j;

      // Level 3 is invalid, CCE 31 holds noise of small magnitude
      words.push_back(kind == 0 ? desc_word(31, 3, 12, 0) : desc_word(31, 1, 12, 0));
      repeat (tail) words.push_back(desc_word(0, 1, 23, 0));
      job = compose(
          $sformatf(
              "%s record ahead of %0d trailing members", kinds[kind], tail
          ),
          base,
          words,
          1,
          QUEUE_DEPTH
      );
      for (int i = LLRS_PER_CCE * (CCE_DEPTH - 1); i < CORESET_LLRS; i++)
        job.llr[i] = env.rng.range(-2, 2);
      env.run_job(job, ORDER_BEFORE);
      expect_records(job.name, scan_records(job, job.budget));

      // The second descriptor's record is the last one
      j = env.sink.data.size() - 1;
      if (tail == QUEUE_DEPTH - 2 && j >= env.sink_mark && env.sink.data[j][5:0] == 6'd1
          && env.sink.data[j][7:6] == (kind == 0 ? 2'd3 : 2'd1))
        hit($sformatf("%s record ahead of %0d trailing members", kinds[kind], tail));
      job.release_model();
    endtask

    // ------------------------------------------------------------------------
    // cce_edges
    // ------------------------------------------------------------------------

    // DCIs encoded in the bench whose CCEs end exactly at the last loaded
    // CCE, at both ends of each level's payload range, with the stream
    // ending inside the next CCE. Next to them sit descriptors one CCE past
    // the count and one payload bit outside the range, which must be
    // INVALID. The output stalls for hundreds of cycles now and then, also
    // inside records.
    task automatic test_cce_edges();
      int jobs = 20;
      int levels[5] = '{1, 2, 4, 8, 16};
      void'($value$plusargs("jobs=%d", jobs));
      for (int n = 0; n < jobs; n++) edge_job(n);

      foreach (levels[k]) begin
        int top = top_payload(levels[k]);
        expect_hit($sformatf("level %0d A = %0d FOUND on the last loaded CCE", levels[k], A_MIN));
        expect_hit($sformatf("level %0d A = %0d FOUND on the last loaded CCE", levels[k], top));
        expect_hit($sformatf("level %0d INVALID one CCE past the count", levels[k]));
      end
      expect_hit("level 16 FOUND on CCEs 16 to 31");
      expect_hit("FOUND at an unaligned first CCE");
      expect_hit("INVALID one payload bit outside the range");
      expect_hit("output stalled 100 cycles inside a FOUND record");
    endtask

    task automatic edge_job(int n);
      tb_job job = new($sformatf("CCE edges %0d", n));
      int levels[5] = '{1, 2, 4, 8, 16};
      int counts[$] = '{32, 31, 24, 17, 16, 12, 9, 8, 5, 3, 2, 1};
      int fits[$];
      int top_level = levels[n%5];
      bit high_end = (n / 5) % 2 == 1;
      int count;
      int last;
      int extra;
      int entries[$];
      int order[$];
      int shuffled[4][$];

      foreach (counts[k]) if (counts[k] >= top_level) fits.push_back(counts[k]);
      count = fits[env.rng.range(0, fits.size()-1)];
      if (n % 10 == 4) count = CCE_DEPTH;
      extra = count == CCE_DEPTH ? 0 : env.rng.range(0, 100);
      job.list_size = env.rng.range(1, env.l_max);
      job.budget    = QUEUE_DEPTH;
      random_rnti_table(job);
      for (int i = 0; i < LLRS_PER_CCE * count + extra; i++)
        job.llr.push_back(env.rng.range(-32, 31));

      // The chosen level ends on the last CCE, the others stack below it
      plan.delete();
      expect_found.delete();
      expect_rnti.delete();
      owner.delete();
      last = count;
      begin
        int stack[$] = '{top_level};
        int rest [$];
        foreach (levels[k]) if (levels[k] != top_level) rest.push_back(levels[k]);
        while (rest.size() != 0) begin
          int pick = env.rng.range(0, rest.size() - 1);
          stack.push_back(rest[pick]);
          rest.delete(pick);
        end
        foreach (stack[k]) begin
          tb_candidate item = new();
          int          top = top_payload(stack[k]);
          if (last < stack[k]) continue;
          item.level = stack[k];
          item.first = last - stack[k];
          if (k == 0) item.payload = high_end ? top : A_MIN;
          else if (env.rng.chance(60)) item.payload = env.rng.chance(50) ? top : A_MIN;
          else item.payload = env.rng.range(A_MIN, top);
          item.profile = k == 0 ? PROFILE_FULL :
              env.rng.chance(15) ? PROFILE_FLIPS : env.rng.range(0, 2);
          plan.push_back(item);
          last = item.first;
        end
      end

      // Descriptors: each candidate through its list, the top one also
      // through another list, and the invalid neighbours of the top one
      foreach (plan[c]) begin
        int list = place_candidate(job, plan[c]);
        push_expected(job, c, list, plan[c].profile == PROFILE_FLIPS ? -1 : 1);
        if (c == 0)
          push_expected(job, c, (list + env.rng.range(1, RNTI_LISTS - 1)) % RNTI_LISTS, 0);
      end
      if (plan[0].first + 1 <= 31) begin
        push_expected(job, 0, 0, -1);
        job.desc[job.desc.size()-1] =
            desc_word(plan[0].first + 1, plan[0].level, plan[0].payload, env.rng.range(0, 3));
      end
      push_expected(job, 0, 0, -1);
      job.desc[job.desc.size()-1] = desc_word(
          plan[0].first,
          plan[0].level,
          env.rng.chance(
              50
          ) ? A_MIN - 1 : A_MAX + 1,
          env.rng.range(
              0, 3)
      );
      if (plan[0].level == 1) begin
        push_expected(job, 0, 0, -1);
        job.desc[job.desc.size()-1] =
            desc_word(plan[0].first, 1, LLRS_PER_CCE - CRC_W + 1, env.rng.range(0, 3));
      end

      // Queue in a random order
      foreach (job.desc[i]) order.push_back(i);
      for (int i = order.size() - 1; i > 0; i--) begin
        int j = env.rng.range(0, i);
        int keep = order[i];
        order[i] = order[j];
        order[j] = keep;
      end
      foreach (order[i]) begin
        shuffled[0].push_back(job.desc[order[i]]);
        shuffled[1].push_back(expect_found[order[i]]);
        shuffled[2].push_back(expect_rnti[order[i]]);
        shuffled[3].push_back(owner[order[i]]);
      end
      job.desc     = shuffled[0];
      expect_found = shuffled[1];
      expect_rnti  = shuffled[2];
      owner        = shuffled[3];

      info($sformatf(
           "%s: %0d CCEs and %0d soft bits, L %0d, level %0d A %0d last, %0d descriptors",
           job.name,
           count,
           extra,
           job.list_size,
           plan[0].level,
           plan[0].payload,
           job.desc.size()
           ));
      env.source.gap_percent   = 10;
      env.sink.ready_percent   = env.rng.range(40, 100);
      env.sink.holdoff_percent = 3;
      env.sink.holdoff_min     = 100;
      env.sink.holdoff_max     = 1500;
      stall_armed              = n % 4 == 0;
      fork
        stall_in_record();
      join_none
      env.run_job(job, order_e'(env.rng.range(0, 2)));
      stall_armed              = 1'b0;
      env.sink.holdoff_percent = 0;
      env.sink.ready_percent   = 100;
      expect_records(job.name, scan_records(job, job.budget));
      clean_truth(job);
      edge_points(job, count);
      job.release_model();
    endtask

    // Holds the output for 300 cycles after the first beat taken inside a
    // record, once per armed job
    task automatic stall_in_record();
      while (stall_armed) begin
        @(posedge env.vif.clk);
        if (env.vif.rst_n && env.vif.m_axis_tvalid && env.vif.m_axis_tready
            && !env.vif.m_axis_tlast) begin
          env.sink.hold_until = env.vif.cycle + 300;
          stall_armed = 1'b0;
        end
      end
    endtask

    // Corners of the records just checked
    function void edge_points(tb_job job, int count);
      int j = env.sink_mark;
      while (j < env.sink.data.size()) begin
        logic [63:0] header = env.sink.data[j];
        int length = record_beats(header);
        int first = int'(header[44:40]);
        int level = int'(header[36:32]);
        int payload = int'(header[27:20]);
        int top = top_payload(level);
        if (header[7:6] == 2'd0) begin
          if (first + level == count && (payload == A_MIN || payload == top))
            hit($sformatf("level %0d A = %0d FOUND on the last loaded CCE", level, payload));
          if (level == 16 && first == 16) hit("level 16 FOUND on CCEs 16 to 31");
          if (first % level != 0) hit("FOUND at an unaligned first CCE");
          for (int k = j + 1; k < j + length && k < env.sink.data.size(); k++)
          if (env.sink.when[k] - env.sink.when[k-1] > 100)
            hit("output stalled 100 cycles inside a FOUND record");
        end else if (header[7:6] == 2'd3) begin
          if (first + level == count + 1)
            hit($sformatf("level %0d INVALID one CCE past the count", level));
          if (payload == A_MIN - 1 || payload == A_MAX + 1 || payload + CRC_W == LLRS_PER_CCE + 1)
            hit("INVALID one payload bit outside the range");
        end
        j += length;
      end
    endfunction
  endclass

endpackage
