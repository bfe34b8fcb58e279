// ----------------------------------------------------------------------------
// hfs_tb_columns_pkg.sv : channel-buffer column tests
// ----------------------------------------------------------------------------

package hfs_tb_columns_pkg;

  import hfs_pkg::*;
  import hfs_model_dpi_pkg::*;
  import hfs_tb_pkg::*;
  import hfs_tb_directed_pkg::*;
  import hfs_tb_corner_pkg::*;
  import hfs_tb_control_pkg::*;
  import hfs_tb_edge_pkg::*;

  // ==========================================================================
  // Follower kinds
  // ==========================================================================

  localparam int KIND_AL1_PUNCTURING = 0;
  localparam int KIND_AL1_SHORTENING = 1;
  localparam int KIND_AL2_PUNCTURING = 2;
  localparam int KIND_AL2_SHORTENING = 3;
  localparam int KINDS = 4;

  localparam int GROUPS = 3;
  localparam int GROUP_FOLLOWERS = 4;
  localparam int HALF_CCES = CCE_DEPTH / 2;

  // Followers of one job: four of each level-1 kind, two of each level-2 kind
  localparam int KIND_COUNTS[KINDS] = '{4, 4, 2, 2};

  function automatic string kind_name(int kind);
    case (kind)
      KIND_AL1_PUNCTURING: return "level 1 puncturing";
      KIND_AL1_SHORTENING: return "level 1 shortening";
      KIND_AL2_PUNCTURING: return "level 2 puncturing";
      default:             return "level 2 shortening";
    endcase
  endfunction

  function automatic int kind_level(int kind);
    return kind < KIND_AL2_PUNCTURING ? 1 : 2;
  endfunction

  // Payload range of a kind, from the N and rate-matching rules at E = 108 and 216
  function automatic int kind_low(int kind);
    case (kind)
      KIND_AL1_SHORTENING: return 24;
      KIND_AL2_SHORTENING: return 71;
      default:             return A_MIN;
    endcase
  endfunction

  function automatic int kind_high(int kind);
    case (kind)
      KIND_AL1_PUNCTURING: return 23;
      KIND_AL1_SHORTENING: return 84;
      KIND_AL2_PUNCTURING: return 70;
      default:             return A_MAX;
    endcase
  endfunction

  // ==========================================================================
  // Column tests
  // ==========================================================================

  class tb_columns extends tb_edge;
    int group_first[$];

    function new(tb_env environment);
      super.new(environment);
    endfunction

    task automatic run(string name, string job_path);
      env.apply_pins();
      case (name)
        "chan_columns": test_chan_columns();
        default:        super.run(name, job_path);
      endcase
    endtask

    // ------------------------------------------------------------------------
    // chan_columns
    // ------------------------------------------------------------------------

    // Each job holds three N = 512 hypotheses with clean DCIs, and each is
    // followed in the queue by four level-1 and level-2 candidates, so the
    // first follower's rate recovery runs while the large decode still reads
    // the macros. The kind that comes first rotates over the jobs.
    task automatic test_chan_columns();
      int jobs = 4;
      void'($value$plusargs("jobs=%d", jobs));
      for (int n = 0; n < jobs; n++) columns_job(n);

      for (int kind = 0; kind < KINDS; kind++) begin
        expect_hit({"FOUND ", kind_name(kind)});
        if (jobs >= KINDS) expect_hit({"FOUND ", kind_name(kind), " behind N = 512"});
      end
      expect_hit("FOUND level 8 repetition");
      expect_hit("FOUND level 4 puncturing");
    endtask

    // Kind, N and rate matching of a follower, from the bench's own rules
    function void check_kind(tb_candidate item, int kind);
      string what = kind_name(kind);
      int e = LLRS_PER_CCE * item.level;
      int n = 1 << mother_log2(item.payload, item.level);
      bit puncturing = e < n && 16 * (item.payload + CRC_W) <= 7 * e;
      int mode = puncturing ? int'(RM_PUNCTURING) : int'(RM_SHORTENING);
      int model_n = 1 << hfs_model_code(item.payload, e, 0);
      int model_mode = hfs_model_code_rm_mode();
      bit ok = n == (item.level == 1 ? 128 : 256) && e < n
          && puncturing == (kind == KIND_AL1_PUNCTURING || kind == KIND_AL2_PUNCTURING);
      check(ok && model_n == n && model_mode == mode, $sformatf(
            "A %0d at level %0d is %s with N %0d (model N %0d, mode %0d)",
            item.payload,
            item.level,
            what,
            n,
            model_n,
            model_mode
            ), 1'b1);
    endfunction

    function void shuffle(ref int items[$]);
      for (int i = items.size() - 1; i > 0; i--) begin
        int k = env.rng.range(0, i);
        int held = items[i];
        items[i] = items[k];
        items[k] = held;
      end
    endfunction

    // Payload of a kind, often at an edge of its range
    function int kind_payload(int kind);
      if (env.rng.chance(30)) return env.rng.chance(50) ? kind_low(kind) : kind_high(kind);
      return env.rng.range(kind_low(kind), kind_high(kind));
    endfunction

    task automatic columns_job(int n);
      tb_job job = new($sformatf("columns %0d", n));
      int leader_base = n % 2 == 0 ? 0 : HALF_CCES;
      int follower_base = n % 2 == 0 ? HALF_CCES : 0;
      string layout = "";
      int first;

      int pool[$];
      int order[$];
      int kinds[$];
      int leader_levels[GROUPS] = '{8, 4, 4};
      tb_candidate leaders[GROUPS];
      tb_candidate followers[$];

      job.list_size = env.l_max;
      job.budget    = QUEUE_DEPTH;
      random_rnti_table(job);
      plan.delete();
      expect_found.delete();
      expect_rnti.delete();
      owner.delete();
      group_first.delete();
      for (int i = 0; i < CORESET_LLRS; i++) job.llr.push_back(env.rng.range(-32, 31));

      // Leaders in one half of the CORESET, the level-8 one placed first or last
      if (env.rng.chance(50)) leader_levels = '{4, 4, 8};
      first = leader_base;
      foreach (leader_levels[g]) begin
        leaders[g]         = new();
        leaders[g].first   = first;
        leaders[g].level   = leader_levels[g];
        leaders[g].payload = leader_levels[g] == 8 ? BOUND_PAYLOAD : env.rng.range(60, A_MAX);
        leaders[g].profile = PROFILE_FULL;
        first += leader_levels[g];
      end

      // Followers: each group opens with its own kind, the rest are drawn
      for (int kind = 0; kind < KINDS; kind++)
        for (int k = 0; k < KIND_COUNTS[kind]; k++) pool.push_back(kind);
      for (int g = 0; g < GROUPS; g++) begin
        int lead = (GROUPS * n + g) % KINDS;
        foreach (pool[i])
        if (pool[i] == lead) begin
          pool.delete(i);
          break;
        end
        kinds.push_back(lead);
      end
      shuffle(pool);
      foreach (pool[i]) kinds.push_back(pool[i]);

      // Followers in the other half, in an order of their own
      foreach (kinds[i]) order.push_back(i);
      shuffle(order);
      foreach (kinds[i]) followers.push_back(null);
      first = follower_base;
      foreach (order[i]) begin
        int          kind = kinds[order[i]];
        tb_candidate item = new();
        item.first   = first;
        item.level   = kind_level(kind);
        item.payload = kind_payload(kind);
        item.profile = env.rng.chance(25) ? PROFILE_SMALL : PROFILE_FULL;
        check_kind(item, kind);
        followers[order[i]] = item;
        first += item.level;
      end

      // Queue: each leader, then its group
      for (int g = 0; g < GROUPS; g++) begin
        add_candidate(job, leaders[g]);
        layout = {
          layout,
          $sformatf(" | AL%0d@%0d A%0d", leaders[g].level, leaders[g].first, leaders[g].payload)
        };
        for (int k = 0; k < GROUP_FOLLOWERS; k++) begin
          int f = k == 0 ? g : GROUPS + (GROUP_FOLLOWERS - 1) * g + k - 1;
          if (k == 0) group_first.push_back(job.desc.size());
          add_candidate(job, followers[f]);
          layout = {
            layout,
            $sformatf(
                " AL%0d@%0d A%0d", followers[f].level, followers[f].first, followers[f].payload
            )
          };
        end
      end
      info($sformatf("%s: L %0d, queue%s", job.name, job.list_size, layout));

      // A wrong row or quad of the first follower of a group must show
      foreach (group_first[g]) begin
        check_row_weight(job, group_first[g], 90);
        check_quad_weight(job, group_first[g], 90);
      end

      env.sink.ready_percent = n % 2 == 0 ? 100 : 60;
      env.source.gap_percent = 10;
      env.run_job(job, order_e'(n % 3));
      clean_truth(job);
      behind_hits(job);
      env.sink.ready_percent = 100;
      job.release_model();
    endtask

    // Quads of four soft bits of a level-1 or level-2 candidate whose
    // negation changes its record in the model. N - E is a multiple of four
    // at both levels, so each quad lands on one quad of the channel buffer.
    function void check_quad_weight(tb_job job, int index, int minimum_percent);
      int         word = job.desc[index];
      int         start = LLRS_PER_CCE * (word & 'h1F);
      int         length = LLRS_PER_CCE * ((word >> 8) & 'h1F);
      int         changed = 0;
      int         total = 0;
      tb_job      probe = compose("quad probe", job, '{word}, job.list_size, QUEUE_DEPTH);
      beat_list_t original = model_beats(probe);
      for (int quad = 0; quad < length / QUAD_LLRS; quad++) begin
        probe.llr = job.llr;
        for (int i = 0; i < QUAD_LLRS; i++) begin
          int at = start + QUAD_LLRS * quad + i;
          probe.llr[at] = job.llr[at] == -32 ? 31 : -job.llr[at];
        end
        if (!same_beats(model_beats(probe), original)) changed++;
        total++;
      end
      check(changed * 100 >= minimum_percent * total, $sformatf(
            "%s: negating a quad changes the record of descriptor %0d in %0d of %0d (at least %0d percent)",
            job.name,
            index,
            changed,
            total,
            minimum_percent
            ));
    endfunction

    function void add_candidate(tb_job job, tb_candidate item);
      plan.push_back(item);
      push_expected(job, plan.size() - 1, place_candidate(job, item), 1);
    endfunction

    // FOUND records of the followers that open a group
    function void behind_hits(tb_job job);
      int j = env.sink_mark;
      while (j < env.sink.data.size()) begin
        logic [63:0] header = env.sink.data[j];
        int          index = int'(header[5:0]);
        foreach (group_first[g]) begin
          if (group_first[g] == index && header[7:6] == 2'd0) begin
            tb_candidate item = plan[owner[index]];
            int          kind;
            bit          puncturing;
            void'(hfs_model_code(item.payload, LLRS_PER_CCE * item.level, 0));
            puncturing = hfs_model_code_rm_mode() == int'(RM_PUNCTURING);
            kind = 2 * (item.level - 1) + (puncturing ? 0 : 1);
            hit({"FOUND ", kind_name(kind), " behind N = 512"});
          end
        end
        j += record_beats(header);
      end
    endfunction
  endclass

endpackage
