// ROW PORTS
// Tables on port 0, on port 1 and striped over both, each job with its own port-1 offset. Each
// row memory holds only the rows placed on it, so a read on the wrong port or at a wrong
// address fails at its AR, and the final checks compare every bag with the reference model.
virtual class vd_test_stripe_base extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction

  // A table of INT8 rows with the given place, row count and indexing
  function vd_table place_table(int place, longint unsigned rows, int beats, bit hashed, int policy,
                                int mode = MODE_SUM);
    vd_table table_desc = new();
    table_desc.beats = 4'(beats);
    table_desc.mode = 2'(mode);
    table_desc.policy = 2'(policy);
    table_desc.rows_kind = 0;
    table_desc.hashed_pct = hashed ? 100 : 0;
    table_desc.region = env.alloc.table_region();
    table_desc.post_randomize();
    table_desc.rows  = rows;
    table_desc.place = 2'(place);
    return table_desc;
  endfunction

  // Feature f reads table f of the set, and every bag the same number of IDs
  function void use_tables(vd_table tables[$], int samples, int length);
    env.knobs.shared_tables = tables;
    env.knobs.one_table_per_feature = 1;
    env.knobs.tables_min = tables.size();
    env.knobs.tables_max = tables.size();
    env.knobs.features_min = tables.size();
    env.knobs.features_max = tables.size();
    env.knobs.samples_min = samples;
    env.knobs.samples_max = samples;
    env.knobs.len_min = length;
    env.knobs.len_max = length;
    env.knobs.empty_pct = 0;
    env.knobs.malformed_pm = 0;
    env.knobs.repeat_pct = 0;
    env.knobs.oor_pct = 0;
  endfunction

  // The IDs of each table's bags, taken in turn from its list
  static function void set_ids(vd_job job, longint unsigned ids[int][$]);
    int next[int];
    for (int k = 0; k < job.bags(); k++) begin
      int table_number;
      table_number = job.fmap_table[k%job.features];
      if (!ids.exists(table_number)) continue;
      if (!next.exists(table_number)) next[table_number] = 0;
      for (int i = job.offsets[k]; i < job.offsets[k+1]; i++) begin
        job.ids[i] = ids[table_number][next[table_number]%ids[table_number].size()];
        next[table_number]++;
      end
    end
  endfunction

  // Row reads split at 4 KB on a port
  function longint splits(vd_row_mem port_mem);
    return port_mem.ar_count - port_mem.reads_count;
  endfunction
endclass

// LIMITS
// Striped tables of 1, 2 and 2^32 rows, the clamp row of striped tables with odd and even row
// counts, and port-1 offsets of 0, near 2^32 - 1 and 2^32 - 1, the last with a port-1 table
// whose addresses pass 2^64
class vd_test_stripe_limits extends vd_test_stripe_base;
  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.row.lat_min = 20;
    env.row.lat_max = 80;
  endfunction

  virtual task body();
    vd_table tables[$];
    longint unsigned ids[int][$];
    bit [31:0] offsets[3];
    longint unsigned odd_rows;
    longint unsigned even_rows;
    longint unsigned top;

    // TABLES
    top = 64'd1 << 32;
    odd_rows = 2 * longint'($urandom_range(5000, 1)) + 1;
    even_rows = 2 * longint'($urandom_range(5000, 1));
    tables.push_back(place_table(PLACE_STRIPED, 1, 1, 0, POLICY_CLAMP));
    ids[0] = '{0, 1, 5, 64'hFFFF_FFFF_FFFF_FFFF};
    tables.push_back(place_table(PLACE_STRIPED, 2, 2, 0, POLICY_ZERO));
    ids[1] = '{0, 1, 2, 1, 0, 64'h8000_0000_0000_0000};
    tables.push_back(place_table(PLACE_STRIPED, top, 1, 0, POLICY_ZERO));
    ids[2] = '{0, 1, top - 1, top - 2, top / 2, top / 2 + 1, top, longint'($urandom)};
    tables.push_back(place_table(PLACE_STRIPED, odd_rows, 3, 0, POLICY_CLAMP, MODE_MEAN));
    ids[3] = '{odd_rows - 1, odd_rows, odd_rows + 7, 64'hFFFF_FFFF_FFFF_FFFF, 0, 1};
    tables.push_back(place_table(PLACE_STRIPED, even_rows, 3, 0, POLICY_CLAMP, MODE_MAX));
    ids[4] = '{even_rows - 1, even_rows, even_rows + 7, 64'hFFFF_FFFF_FFFF_FFFF, 0, 1};
    tables.push_back(place_table(PLACE_STRIPED, top, 2, 1, POLICY_ZERO));
    tables.push_back(place_table(PLACE_PORT1, top, 4, 0, POLICY_ZERO));
    ids[6] = '{0, 1, top - 1, top - 2, 12345};
    tables.push_back(place_table(PLACE_STRIPED, 1, 1, 1, POLICY_ZERO));
    tables.push_back(place_table(PLACE_STRIPED, 2, 1, 1, POLICY_ZERO));
    tables.push_back(place_table(PLACE_PORT0, top, 1, 0, POLICY_ZERO));
    ids[9] = '{0, top - 1, 1};
    use_tables(tables, 3, 6);

    // JOBS
    offsets[0] = 0;
    offsets[1] = 32'hFFFF_FFFF - $urandom_range(255, 1);
    offsets[2] = 32'hFFFF_FFFF;
    env.setup_ring(3);
    foreach (offsets[j]) begin
      vd_job job;
      job = env.make_job();
      job.row1_offset = offsets[j];
      job.row1_set = 1;

      // The last job's port-1 table starts 1 GB below 2^64, so its rows wrap
      if (j == 2) begin
        vd_table moved = new job.tbl[6];
        moved.base = 64'hFFFF_FFFF_C000_0000;
        job.tbl[6] = moved;
      end
      set_ids(job, ids);
      env.submit(job);
      env.doorbell();
    end
    env.wait_done();
    vd_log::check(
        env.row.reads_count != 0 && env.row1.reads_count != 0, $sformatf(
        "row reads %0d on port 0 and %0d on port 1", env.row.reads_count, env.row1.reads_count));
    env.final_checks();
  endtask
endclass

// ROWS ACROSS 4 KB
// Rows of 3, 5 and 7 beats on port 1 and striped, with bases just below a 4 KB line, so the
// first rows of each port's half cross it
class vd_test_stripe_cross4k extends vd_test_stripe_base;
  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.knobs.hashed_pct = 0;
    env.knobs.rows_mask = 1 << 0;
    env.knobs.oor_pct = 0;
    env.knobs.len_min = 4;
    env.knobs.len_max = 16;
    env.knobs.row1_kinds = 1 << ROW1_ZERO | 1 << ROW1_SMALL | 1 << ROW1_TOP;
  endfunction

  virtual task body();
    int sizes[3] = '{3, 5, 7};
    env.setup_ring(3);
    for (int j = 0; j < 4; j++) begin
      vd_job job;
      job = env.make_job();
      foreach (job.tbl[t]) begin
        job.tbl[t].beats = 4'(sizes[(t+j)%3]);
        job.tbl[t].place = (t + j) % 2 ? PLACE_PORT1 : PLACE_STRIPED;
        job.tbl[t].base  = job.tbl[t].region + 4096 * 5 - 64 * (1 + t % 7);
      end
      foreach (job.fmap_table[f]) job.fmap_beats[f] = job.tbl[job.fmap_table[f]].beats;
      relayout(job);
      env.submit(job);
      env.doorbell();
    end
    env.wait_done();
    vd_log::info($sformatf(
                 "row reads split at 4 KB: %0d of %0d on port 0, %0d of %0d on port 1",
                 splits(
                     env.row
                 ),
                 env.row.reads_count,
                 splits(
                     env.row1
                 ),
                 env.row1.reads_count
                 ));
    vd_log::check(splits(env.row) > 0, "no row read on port 0 crossed 4 KB");
    vd_log::check(splits(env.row1) > 0, "no row read on port 1 crossed 4 KB");
    env.final_checks();
  endtask

  // Place the features one after another once their beats have changed
  function void relayout(vd_job job);
    int position = 0;
    foreach (job.fmap_beats[f]) begin
      job.fmap_offset[f] = position;
      position += 64 * job.fmap_beats[f];
    end
    job.stride   = position;
    job.emb_addr = env.alloc.take(longint'(job.samples) * job.stride + 64, 64);
  endfunction
endclass

// KEEP CACHE ACROSS PLACES AND OFFSETS
// Pairs of jobs on copies of one table set, both in flight, where the second asks to keep the
// cache. The cache must be kept only while every cached table keeps its place and, once a
// cached table reads port 1, the job keeps its port-1 offset. Rows at another offset hold other
// data, so a line kept by mistake fails the embedding check.
class vd_test_stripe_keep extends vd_test_stripe_base;
  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.knobs.samples_min = 4;
    env.knobs.samples_max = 4;
    env.knobs.features_min = 6;
    env.knobs.features_max = 6;
    env.knobs.tables_min = 3;
    env.knobs.tables_max = 3;
    env.knobs.len_min = 4;
    env.knobs.len_max = 12;
    env.knobs.rows_mask = 1 << 0;
    env.knobs.hashed_pct = 50;
    env.knobs.oor_pct = 0;
    env.knobs.beats_max = 4;
    env.knobs.mask_mode = MASKS_FULL;
    env.knobs.place_mask = 1 << PLACE_PORT0 | 1 << PLACE_PORT1 | 1 << PLACE_STRIPED;
    env.row.lat_min = 60;
    env.row.lat_max = 200;
  endfunction

  // A job on copies of the given tables, with the given places, offset and keep bit
  function vd_job follow_job(vd_table from[$], int places[$], bit [31:0] offset, bit keep);
    vd_table copies[$];
    vd_job   job;
    foreach (from[t]) begin
      vd_table copy = new from[t];
      copy.place = 2'(places[t]);
      copies.push_back(copy);
    end
    env.knobs.shared_tables = copies;
    job = env.make_job();
    env.knobs.shared_tables.delete();
    job.row1_offset = offset;
    job.row1_set = 1;
    job.control[3] = keep;
    return job;
  endfunction

  virtual task body();
    vd_job first;
    vd_table tables[$];
    int places[$];
    int striped[$];
    int port0[$];
    bit [31:0] offset;
    bit [31:0] other;
    vd_job plan[$];

    env.setup_ring(3);
    first = env.make_job();
    first.tbl[0].place = PLACE_STRIPED;
    first.tbl[1].place = PLACE_PORT1;
    first.tbl[2].place = PLACE_PORT0;
    tables = first.tbl;
    foreach (tables[t]) places.push_back(tables[t].place);
    striped = '{PLACE_STRIPED, PLACE_STRIPED, PLACE_STRIPED};
    port0 = '{PLACE_PORT0, PLACE_PORT0, PLACE_PORT0};
    offset = $urandom_range(16'hFFFF, 1);
    other = offset + $urandom_range(255, 1);
    first.row1_offset = offset;
    first.row1_set = 1;
    first.control[3] = 0;

    // The second of each pair keeps the cache, or must not
    plan.push_back(first);
    plan.push_back(follow_job(tables, places, offset, 1));  // kept
    plan.push_back(follow_job(tables, places, other, 1));  // new offset
    plan.push_back(follow_job(tables, places, other, 1));  // kept
    plan.push_back(follow_job(tables, striped, other, 1));  // new places
    plan.push_back(follow_job(tables, striped, offset, 1));  // new offset
    plan.push_back(follow_job(tables, port0, offset, 1));  // new places
    plan.push_back(follow_job(tables, port0, other, 1));  // kept, nothing on port 1
    for (int j = 0; j < plan.size(); j += 2) begin
      env.submit(plan[j]);
      env.submit(plan[j+1]);
      env.doorbell();
      env.wait_done();
      vd_log::check(plan[j+1].desc_ar_cycle < plan[j].record_aw_cycle, $sformatf(
                    "job %0d fetched at %0d, after job %0d wrote its record at %0d",
                    plan[j+1].index,
                    plan[j+1].desc_ar_cycle,
                    plan[j].index,
                    plan[j].record_aw_cycle
                    ));
    end
    env.final_checks();
  endtask
endclass

// AR QUEUES FULL
// ARREADY is held low on both ports, then on port 1 alone and then on port 0 alone, each for
// long enough that the ports' AR queues fill, with striped tables and offsets of every kind
class vd_test_stripe_queues extends vd_test_stripe_base;
  int hold;

  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.knobs.samples_min = 6;
    env.knobs.samples_max = 6;
    env.knobs.features_min = 8;
    env.knobs.features_max = 8;
    env.knobs.tables_min = 4;
    env.knobs.tables_max = 4;
    env.knobs.len_min = 16;
    env.knobs.len_max = 24;
    env.knobs.rows_mask = 1 << 1 | 1 << 2;
    env.knobs.place_mask = 1 << PLACE_STRIPED | 1 << PLACE_PORT1;
    env.knobs.row1_kinds = 1 << ROW1_SMALL | 1 << ROW1_ANY;
    env.row.lat_min = 40;
    env.row.lat_max = 120;
    hold = env.arg("HOLD", 3000);
  endfunction

  // Holds ARREADY low on the chosen ports while a job runs, and returns the longest wait of an
  // AR on each
  task block(bit port0, bit port1, output int longest[2]);
    longest = '{0, 0};
    env.row.ar_block = port0;
    env.row1.ar_block = port1;
    repeat (hold) begin
      @(posedge env.vif.clk);
      if (env.row.ar_wait > longest[0]) longest[0] = env.row.ar_wait;
      if (env.row1.ar_wait > longest[1]) longest[1] = env.row1.ar_wait;
    end
    env.row.ar_block  = 0;
    env.row1.ar_block = 0;
  endtask

  virtual task body();
    int longest[2];
    bit blocked[3] [2] = '{'{1, 1}, '{0, 1}, '{1, 0}};
    env.setup_ring(3);
    foreach (blocked[phase]) begin
      env.submit(env.make_job());
      env.submit(env.make_job());
      env.doorbell();
      block(blocked[phase][0], blocked[phase][1], longest);
      vd_log::info($sformatf(
                   "ARREADY low on port 0 %0d, port 1 %0d for %0d cycles: longest AR wait %0d and %0d, reads outstanding %0d and %0d",
                   blocked[phase][0],
                   blocked[phase][1],
                   hold,
                   longest[0],
                   longest[1],
                   env.row.outstanding,
                   env.row1.outstanding
                   ));
      for (int port = 0; port < 2; port++) begin
        if (blocked[phase][port]) begin
          vd_log::check(longest[port] >= hold / 2, $sformatf(
                        "port %0d: ARREADY low for %0d cycles, but no AR waited longer than %0d",
                        port,
                        hold,
                        longest[port]
                        ));
        end
      end
      env.wait_done();
    end
    env.final_checks();
  endtask
endclass

// BANDWIDTH OVER TWO PORTS
// The bandwidth workload on striped tables, on port 1 or on port 0. With +HALF each port gives
// at most one beat every two cycles, and the case runs the striped workload against its target
// and then the port-0 workload, measured in the same run and only reported. Busy counts the
// beats of both ports together over the window from the first row AR of the second job to the
// last row beat of the fifth.
class vd_test_stripe_bandwidth extends vd_test_bandwidth;
  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    env.knobs.row1_kinds = 1 << ROW1_SMALL;
    if ($test$plusargs("HALF")) begin
      env.row.half_rate  = 1;
      env.row1.half_rate = 1;
    end
  endfunction

  // Five jobs of one place, measured over jobs 2 to 5
  task measure(int place, string label, output real busy);
    vd_job jobs[$];
    vd_job measured[$];
    string name;
    env.knobs.place_mask = 1 << place;
    for (int j = 0; j < 5; j++) begin
      jobs.push_back(env.make_job());
      env.submit(jobs[j]);
      if (j > 0) measured.push_back(jobs[j]);
    end
    env.measure_rows(measured);
    env.doorbell();
    env.wait_done();
    busy = env.both.share();
    name = $sformatf("%s_p%0d_l%0d", label, env.knobs.len_min, env.arg("LAT", 192));
    $display("MEASURE row_busy_%s %.4f", name, busy);
    $display("MEASURE row_share_port0_%s %.4f", name, env.both.port_share(0));
    $display("MEASURE row_share_port1_%s %.4f", name, env.both.port_share(1));
    vd_log::info($sformatf(
                 "%s: %0d beats in %0d cycles, %0d cycles with a beat on either port",
                 name,
                 env.both.beats,
                 env.both.span(),
                 env.both.busy_cycles
                 ));
    vd_log::check(env.both.span() > 0, $sformatf("%s: no row beats in the window", name));
  endtask

  virtual task body();
    real busy;
    real target;
    real ceiling;
    int pooling;
    string prefix;
    pooling = env.knobs.len_min;
    target  = (env.arg("LAT", 192) >= 400) ? 0.80 : 0.88;
    ceiling = real'(pooling) / real'(pooling + 1);
    if (real'(pooling) / 2.0 < ceiling) ceiling = real'(pooling) / 2.0;
    env.setup_ring(3);
    if (env.row.half_rate) begin
      measure(PLACE_STRIPED, "striped_half", busy);
      check_target("striped_half", busy, target, ceiling);
      measure(PLACE_PORT0, "port0_half", busy);
      vd_log::info(
          $sformatf(
          "port0_half %.4f is reported only, as one port at half rate gives at most 0.5", busy));
    end else begin
      int place = env.arg("PLACE", PLACE_STRIPED);
      prefix = place == PLACE_STRIPED ? "striped" : $sformatf("port%0d", place);
      measure(place, prefix, busy);
      check_target(prefix, busy, target, ceiling);
    end
    env.final_checks();
  endtask

  function void check_target(string label, real busy, real target, real ceiling);
    string name;
    name = $sformatf("row_busy_%s_p%0d_l%0d", label, env.knobs.len_min, env.arg("LAT", 192));
    vd_log::check(busy <= ceiling + 0.005, $sformatf(
                  "%s %.4f above the port bound %.4f", name, busy, ceiling));
    if (env.knobs.len_min < 20) begin
      vd_log::info($sformatf("%s: pooling %0d has no target", name, env.knobs.len_min));
    end else if (env.num_reads == 256 && env.num_slots == 64) begin
      vd_log::check(busy >= target, $sformatf("%s %.4f below the target %.2f", name, busy, target));
    end
  endfunction
endclass

function vd_test make_stripe_test(string name, vd_env env);
  vd_test_stripe_limits limits;
  vd_test_stripe_cross4k cross4k;
  vd_test_stripe_keep keep;
  vd_test_stripe_queues queues;
  vd_test_stripe_bandwidth bandwidth;
  case (name)
    "stripe_limits": begin
      limits = new(env);
      return limits;
    end
    "stripe_cross4k": begin
      cross4k = new(env);
      return cross4k;
    end
    "stripe_keep": begin
      keep = new(env);
      return keep;
    end
    "stripe_queues": begin
      queues = new(env);
      return queues;
    end
    "stripe_bandwidth": begin
      bandwidth = new(env);
      return bandwidth;
    end
    default: return null;
  endcase
endfunction
