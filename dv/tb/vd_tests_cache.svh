// CACHE COUNTER SNAPSHOT
class vd_cache_counts;
  longint hit;
  longint miss;
  longint fill;
  longint evict;
  longint flush;

  function vd_cache_counts minus(vd_cache_counts earlier);
    vd_cache_counts difference = new();
    difference.hit   = hit - earlier.hit;
    difference.miss  = miss - earlier.miss;
    difference.fill  = fill - earlier.fill;
    difference.evict = evict - earlier.evict;
    difference.flush = flush - earlier.flush;
    return difference;
  endfunction

  function string text();
    return $sformatf("hits %0d misses %0d fills %0d evictions %0d flushes %0d", hit, miss, fill,
                     evict, flush);
  endfunction
endclass

virtual class vd_cache_test extends vd_test;
  // resident set of the keep rule, by table number
  bit resident_valid;
  vd_table resident[int];
  int resident_line;
  bit [31:0] resident_row1;

  // expectations since the baseline
  vd_cache_counts baseline;
  longint lookups_min;
  longint lookups_max;
  bit lookups_known = 1;
  longint flushes_expected;
  bit flushes_known = 1;
  int accounted;  // jobs of sb.jobs taken into the expectations

  function new(vd_env env);
    super.new(env);
    baseline = new();
  endfunction

  // TABLES AND JOBS
  static function vd_table clone_table(vd_table from);
    vd_table copy = new();
    copy.beats = from.beats;
    copy.mode = from.mode;
    copy.policy = from.policy;
    copy.rows_kind = from.rows_kind;
    copy.base = from.base;
    copy.rows = from.rows;
    copy.seed = from.seed;
    copy.mult = from.mult;
    copy.shift = from.shift;
    copy.hashed = from.hashed;
    copy.mask = from.mask;
    copy.reserved29 = from.reserved29;
    copy.format = from.format;
    copy.frac = from.frac;
    copy.reserved31 = from.reserved31;
    copy.place = from.place;
    copy.fixed_rows = from.fixed_rows;
    copy.region = from.region;
    return copy;
  endfunction

  static function void clone_set(input vd_table from[$], output vd_table copy[$]);
    copy.delete();
    foreach (from[t]) copy.push_back(clone_table(from[t]));
  endfunction

  function vd_table new_table(int beats, bit [3:0] mask, bit hashed = 0);
    vd_table table_desc = new();
    table_desc.beats = 4'(beats);
    table_desc.mode = 2'($urandom_range(3));
    table_desc.policy = POLICY_ZERO;
    table_desc.rows_kind = 4;
    table_desc.fixed_rows = 1 << 20;
    table_desc.hashed_pct = hashed ? 100 : 0;
    table_desc.region = env.alloc.table_region();
    table_desc.post_randomize();
    table_desc.mask = mask;
    return table_desc;
  endfunction

  // Row index an ID reads in a table, for IDs that are always in range
  static function longint unsigned row_of(vd_table table_desc, longint unsigned id);
    if (table_desc.hashed) return vd_ref::hash_row(id, table_desc.seed, table_desc.rows);
    return id;
  endfunction

  // Distinct IDs whose rows are distinct in the table
  function void fresh_ids(vd_table table_desc, int count, ref longint unsigned ids[$]);
    bit used[longint unsigned];
    ids.delete();
    while (ids.size() < count) begin
      longint unsigned id;
      longint unsigned row;
      id  = table_desc.hashed ? {$urandom, $urandom} : longint'($urandom) % table_desc.rows;
      row = row_of(table_desc, id);
      if (used.exists(row)) continue;
      used[row] = 1;
      ids.push_back(id);
    end
  endfunction

  // A job on the given tables, feature f on table f, with the IDs of each feature in order
  function vd_job directed_job(vd_table tables[$], longint unsigned ids[$][$], int bag_len,
                               bit keep);
    vd_knobs saved;
    vd_job job;
    int samples;
    int features;
    saved = env.knobs;
    env.knobs = new();
    features = ids.size();
    samples = 1;
    foreach (ids[f])
    if ((ids[f].size() + bag_len - 1) / bag_len > samples)
      samples = (ids[f].size() + bag_len - 1) / bag_len;
    env.knobs.samples_min = samples;
    env.knobs.samples_max = samples;
    env.knobs.features_min = features;
    env.knobs.features_max = features;
    env.knobs.one_table_per_feature = 1;
    env.knobs.len_min = bag_len;
    env.knobs.len_max = bag_len;
    env.knobs.empty_pct = 0;
    env.knobs.repeat_pct = 0;
    env.knobs.start_offset_max = 0;
    env.knobs.shared_tables = tables;
    job = env.make_job();
    env.knobs = saved;

    // Bags shrink to the IDs each feature has left, so every ID is read once
    for (int k = 0; k < job.bags(); k++) begin
      int f;
      int first;
      int length;
      f = k % features;
      first = (k / features) * bag_len;
      length = ids[f].size() - first;
      if (length > bag_len) length = bag_len;
      if (length < 0) length = 0;
      job.offsets[k+1] = job.offsets[k] + length;
      for (int i = 0; i < length; i++) job.ids[job.offsets[k]+i] = ids[f][first+i];
    end
    job.control[3] = keep;
    return job;
  endfunction

  task run_job(vd_job job);
    env.submit(job);
    env.doorbell();
    env.wait_done();
    env.check_jobs();
    account_jobs();
  endtask

  // LOOKUPS AND THE KEEP RULE
  static function int line_beats(vd_job job);
    int line = 0;
    foreach (job.tbl[t]) begin
      if (!job.tbl[t].bad() && job.tbl[t].mask != 0 && job.tbl[t].beats > line)
        line = job.tbl[t].beats;
    end
    return line;
  endfunction

  // Lookups of a checked job: those of bags that ended good, and those of every validated bag
  static function bit job_lookups(vd_job job, output longint low, output longint high);
    low  = 0;
    high = 0;
    if (!job.evaluated) return 0;
    for (int k = 0; k < job.bags(); k++) begin
      int f;
      int table_number;
      int count;
      vd_table table_desc;
      f = k % job.features;
      table_number = job.fmap_table[f];
      if (table_number >= job.tables) continue;
      table_desc = job.tbl[table_number];
      if (!job.feature_table_ok(f) || table_desc.mask == 0) continue;
      if (job.offsets[k+1] < job.offsets[k] || job.offsets[k+1] > job.num_ids) continue;
      if (job.offsets[k+1] - job.offsets[k] > MAX_BAG) continue;
      count = 0;
      for (int i = job.offsets[k]; i < job.offsets[k+1]; i++) begin
        longint unsigned address;
        if (vd_scoreboard::resolve_row(table_desc, job.ids[i], address)) count++;
      end
      high += count;
      if (job.status_words[k][NUM_CAUSES-1:0] == 0) low += count;
    end
    return 1;
  endfunction

  // Lookups of a row already looked up earlier in the same job, the most a flushed job can hit
  static function longint repeated_lookups(vd_job job);
    bit seen[string];
    longint repeats = 0;
    for (int k = 0; k < job.bags(); k++) begin
      int table_number;
      vd_table table_desc;
      table_number = job.fmap_table[k%job.features];
      if (table_number >= job.tables) continue;
      table_desc = job.tbl[table_number];
      if (table_desc.mask == 0) continue;
      for (int i = job.offsets[k]; i < job.offsets[k+1]; i++) begin
        longint unsigned address;
        string key;
        if (!vd_scoreboard::resolve_row(table_desc, job.ids[i], address)) continue;
        key = $sformatf("%0d/%0h", table_number, address);
        if (seen.exists(key)) repeats++;
        seen[key] = 1;
      end
    end
    return repeats;
  endfunction

  static function bit same_fields(vd_table a, vd_table b);
    return a.base == b.base && a.rows == b.rows && a.beats == b.beats && a.hashed == b.hashed &&
        a.seed == b.seed && a.mask == b.mask && a.place == b.place;
  endfunction

  // The port-1 offset counts once a cached table of the job reads port 1
  function bit keep_honoured(vd_job job);
    bit port1;
    if (!job.control[3] || !resident_valid || line_beats(job) != resident_line) return 0;
    port1 = 0;
    foreach (job.tbl[t]) begin
      if (job.tbl[t].bad() || job.tbl[t].mask == 0) continue;
      if (!resident.exists(t)) return 0;
      if (!same_fields(job.tbl[t], resident[t])) return 0;
      if (job.tbl[t].place != PLACE_PORT0) port1 = 1;
    end
    return !port1 || job.row1_offset == resident_row1;
  endfunction

  function void make_resident(vd_job job);
    resident.delete();
    foreach (job.tbl[t]) begin
      if (!job.tbl[t].bad() && job.tbl[t].mask != 0) resident[t] = clone_table(job.tbl[t]);
    end
    resident_line  = line_beats(job);
    resident_row1  = job.row1_offset;
    resident_valid = 1;
  endfunction

  // Flushes a job causes: one at its first lookup unless the keep rule holds
  function int job_flushes(vd_job job, longint low, longint high);
    if (env.cache_kb == 0 || high == 0) return 0;
    if (low == 0) flushes_known = 0;
    if (keep_honoured(job)) return 0;
    make_resident(job);
    return 1;
  endfunction

  function void account_jobs();
    while (accounted < env.sb.jobs.size() && env.sb.jobs[accounted].checked) begin
      vd_job  job;
      longint low;
      longint high;
      job = env.sb.jobs[accounted];
      accounted++;
      if (job.dropped || job.desc_err || job.desc_bad() || job.table_err) continue;
      if (!job_lookups(job, low, high)) begin
        lookups_known = 0;
        flushes_known = 0;
        continue;
      end
      lookups_min += low;
      lookups_max += high;
      flushes_expected += job_flushes(job, low, high);
    end
  endfunction

  // ABORT_DONE of an earlier abort is cleared first, so this abort's interrupt is seen to rise
  task abort_once(int limit = 200_000);
    env.write_reg(REG_INT_STATUS, 1 << INT_ABORT_DONE);
    abort_and_wait(limit);
  endtask

  // An abort invalidates the cache and empties the resident set
  function void note_abort();
    resident_valid = 0;
    resident.delete();
  endfunction

  // Expectations restart from the counters as they are now
  task rebase();
    account_jobs();
    accounted = env.sb.jobs.size();
    read_counts(baseline);
    lookups_min = 0;
    lookups_max = 0;
    lookups_known = 1;
    flushes_expected = 0;
    flushes_known = 1;
  endtask

  // COUNTERS
  task read_counts(output vd_cache_counts counts);
    bit [31:0] value;
    counts = new();
    env.read_reg(REG_CNT_CACHE_HIT, value);
    counts.hit = value;
    env.read_reg(REG_CNT_CACHE_MISS, value);
    counts.miss = value;
    env.read_reg(REG_CNT_CACHE_FILL, value);
    counts.fill = value;
    env.read_reg(REG_CNT_CACHE_EVICT, value);
    counts.evict = value;
    env.read_reg(REG_CNT_CACHE_FLUSH, value);
    counts.flush = value;
  endtask

  // Counters since the baseline against the lookups and keep decisions of the checked jobs
  task check_cache_totals(string when = "at the end");
    vd_cache_counts now;
    vd_cache_counts since;
    account_jobs();
    read_counts(now);
    since = now.minus(baseline);
    vd_log::info($sformatf("cache counters %s: %s", when, since.text()));
    if (env.cache_kb == 0) begin
      vd_log::check(
          now.hit == 0 && now.miss == 0 && now.fill == 0 && now.evict == 0 && now.flush == 0,
          $sformatf("cache counters move without a cache: %s", now.text()));
      return;
    end
    if (lookups_known) begin
      vd_log::check(since.hit + since.miss >= lookups_min && since.hit + since.miss <= lookups_max,
                    $sformatf(
                    "hits %0d plus misses %0d %s outside the %0d to %0d lookups",
                    since.hit,
                    since.miss,
                    when,
                    lookups_min,
                    lookups_max
                    ));
    end
    vd_log::check(now.fill <= now.miss, $sformatf(
                  "%0d fills for %0d misses %s", now.fill, now.miss, when));
    vd_log::check(now.evict <= now.fill, $sformatf(
                  "%0d evictions of valid lines but only %0d fills %s", now.evict, now.fill, when));
    if (flushes_known) vd_log::check_eq({"flushes ", when}, since.flush, flushes_expected);
  endtask

  // A hash of every byte the engine wrote for checked jobs, equal for every cache size
  function bit [63:0] output_digest();
    bit [63:0] digest = 0;
    foreach (env.sb.jobs[j]) begin
      vd_job job = env.sb.jobs[j];
      if (!job.evaluated) continue;
      for (int k = 0; k < job.bags(); k++) begin
        longint unsigned address;
        int s;
        int f;
        s = k / job.features;
        f = k % job.features;
        address = job.emb_addr + longint'(s) * job.stride + job.fmap_offset[f];
        digest = vd_ref::mix64(digest ^ longint'(job.status_words[k]));
        for (int i = 0; i < 64 * job.fmap_beats[f]; i += 8) begin
          bit [63:0] word;
          for (int b = 0; b < 8; b++) word[8*b+:8] = env.mem.read_byte(address + i + b);
          digest = vd_ref::mix64(digest ^ word);
        end
      end
    end
    return digest;
  endfunction

  // Without a cache the tests keep the stimulus of the default size and check only the data
  function bit cache_on();
    return env.cache_kb != 0;
  endfunction

  function int geometry_kb();
    return env.cache_kb != 0 ? env.cache_kb : 256;
  endfunction

  // ROWS BY CACHE SET
  // Rows of table 0 grouped by set at line length `line`, `per_set` rows in each of `sets` sets
  function void rows_in_sets(int line, int table_number, int sets, int per_set,
                             ref int chosen_sets[$], ref longint unsigned rows[$][$]);
    int index[int];
    int all_sets;
    longint unsigned row;
    all_sets = vd_cache_ref::sets(geometry_kb(), line);
    chosen_sets.delete();
    rows.delete();
    while (chosen_sets.size() < sets) begin
      int set;
      set = $urandom_range(all_sets - 1);
      if (index.exists(set)) continue;
      index[set] = chosen_sets.size();
      chosen_sets.push_back(set);
    end
    for (int i = 0; i < sets; i++) begin
      longint unsigned empty[$];
      rows.push_back(empty);
    end
    row = $urandom_range(1 << 19);
    while (1) begin
      int set;
      bit done;
      set = vd_cache_ref::set_of(geometry_kb(), line, table_number, row);
      if (index.exists(set) && rows[index[set]].size() < per_set) rows[index[set]].push_back(row);
      row++;
      done = 1;
      foreach (rows[i]) if (rows[i].size() < per_set) done = 0;
      if (done) break;
    end
  endfunction

  // Keep-cache jobs on `ids` until every lookup hits, which proves every row resident
  task make_resident_rows(vd_table tables[$], longint unsigned ids[$][$], int bag_len, string what);
    vd_cache_counts earlier;
    vd_cache_counts after;
    vd_cache_counts since;
    int tries;
    for (tries = 0; tries < 10; tries++) begin
      read_counts(earlier);
      run_job(directed_job(tables, ids, bag_len, tries != 0));
      read_counts(after);
      since = after.minus(earlier);
      vd_log::info($sformatf("%s, pass %0d: %s", what, tries, since.text()));
      if (!cache_on() || (tries != 0 && since.miss == 0)) break;
    end
    vd_log::check(tries < 10, $sformatf("%s never all resident after 10 passes", what));
  endtask
endclass

// Random jobs with masks, keep flags and shared table sets, whose outputs must not depend on
// the cache
class vd_test_cache_mix extends vd_cache_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    vd_knobs k = env.knobs;
    k.samples_min = 2;
    k.samples_max = 6;
    k.features_min = 2;
    k.features_max = 6;
    k.tables_min = 2;
    k.tables_max = 5;
    k.rows_mask = 5'b00011;
    k.hot_pct = 25;
    k.hot_count = 3;
    k.repeat_pct = 20;
    k.len_max = 20;
    k.mask_mode = MASKS_RANDOM;
    k.keep_pct = 60;
    env.row.lat_min = 10;
    env.row.lat_max = 200;
  endfunction
  virtual task body();
    vd_job previous;
    int share_pct;
    share_pct = env.arg("SHARE_PCT", 50);
    env.setup_ring(4);
    for (int j = 0; j < env.arg("JOBS", 8); j++) begin
      vd_job job;
      env.knobs.shared_tables.delete();
      if (previous != null && $urandom_range(99) < share_pct)
        env.knobs.shared_tables = previous.tbl;
      job = env.make_job();
      env.knobs.shared_tables.delete();
      env.submit(job);
      env.doorbell();
      previous = job;
    end
    env.wait_done();
    env.final_checks();
    check_cache_totals();
    vd_log::info($sformatf("output digest 0x%016h", output_digest()));
  endtask
endclass

// Keep cache honoured on an identical table set, and refused when one field changes
class vd_test_cache_keep extends vd_cache_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.row.lat_min = 20;
    env.row.lat_max = 60;
  endfunction

  task step(string what, vd_table tables[$], longint unsigned ids[$][$], bit honoured);
    vd_cache_counts earlier;
    vd_cache_counts after;
    vd_cache_counts since;
    vd_job job;
    longint low;
    longint high;
    read_counts(earlier);
    job = directed_job(tables, ids, 4, 1);
    run_job(job);
    read_counts(after);
    since = after.minus(earlier);
    void'(job_lookups(job, low, high));
    vd_log::info($sformatf("%s: %s, %0d lookups", what, since.text(), high));
    if (!cache_on()) return;
    vd_log::check_eq({what, ": flushes"}, since.flush, honoured ? 0 : 1);
    vd_log::check_eq({what, ": hits plus misses"}, since.hit + since.miss, high);
    if (honoured) vd_log::check(since.hit > 0, {what, ": keep honoured but nothing hit"});
    else begin
      vd_log::check(since.hit <= repeated_lookups(job), $sformatf(
                    "%s: %0d hits after a flush, only %0d lookups repeat a row",
                    what,
                    since.hit,
                    repeated_lookups(
                        job
                    )
                    ));
    end
  endtask

  virtual task body();
    vd_table tables[$];
    vd_table changed[$];
    longint unsigned ids[$][$];
    string names[$];
    env.setup_ring(3);

    // t0 R=2 all ways, t1 R=4 hashed ways 0-1, t2 R=1 ways 2-3, t3 R=1 uncached
    tables.push_back(new_table(2, 4'hF));
    tables.push_back(new_table(4, 4'h3, 1));
    tables.push_back(new_table(1, 4'hC));
    tables.push_back(new_table(1, 4'h0));
    ids.delete();
    foreach (tables[t]) begin
      longint unsigned list[$];
      fresh_ids(tables[t], 32, list);
      ids.push_back(list);
    end
    baseline = new();
    run_job(directed_job(tables, ids, 4, 0));
    check_cache_totals("after the first job");
    step("identical tables", tables, ids, 1);

    // One cache-relevant field at a time with the same IDs, so a wrong keep would hit old tags
    names = '{"base", "rows", "R", "hashed", "seed", "mask", "L", "enabled table"};
    foreach (names[change]) begin
      clone_set(tables, changed);
      case (change)
        0: changed[0].base += 64 * longint'($urandom_range(1000, 1));
        1: changed[0].rows += 1;
        2: changed[2].beats = 2;
        3: changed[0].hashed = 1;
        4: changed[1].seed ^= 64'h1 << $urandom_range(63);
        5: changed[1].mask = 4'h1;
        6: changed[1].beats = 5;
        default: changed[3].mask = 4'h8;
      endcase
      step({"changed ", names[change]}, changed, ids, 0);
      step({"again after ", names[change]}, changed, ids, 1);
      tables = changed;
    end

    // Tables that drop out of the cache and fields of uncached tables do not refuse the keep
    clone_set(tables, changed);
    changed[3].mask = 0;
    step("cached table dropped", changed, ids, 1);
    clone_set(changed, tables);
    changed[3].base += 64 * 77;
    changed[3].mult ^= 32'h100;
    step("uncached table changed", changed, ids, 1);
    clone_set(changed, tables);
    changed[2].mask = 0;
    step("second cached table dropped", changed, ids, 1);
    env.final_checks();
    check_cache_totals();
  endtask
endclass

// Reset with full lines, then keep cache on the same and on moved tables
class vd_test_cache_keep_reset extends vd_cache_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.row.lat_min = 20;
    env.row.lat_max = 60;
  endfunction

  task expect_step(string what, vd_table tables[$], longint unsigned ids[$][$], bit honoured);
    vd_cache_counts earlier;
    vd_cache_counts after;
    vd_cache_counts since;
    read_counts(earlier);
    run_job(directed_job(tables, ids, 4, 1));
    read_counts(after);
    since = after.minus(earlier);
    vd_log::info($sformatf("%s: %s", what, since.text()));
    if (!cache_on()) return;
    vd_log::check_eq({what, ": flushes"}, since.flush, honoured ? 0 : 1);
    if (honoured) vd_log::check(since.hit > 0, {what, ": keep honoured but nothing hit"});
    else vd_log::check_eq({what, ": hits"}, since.hit, 0);
  endtask

  virtual task body();
    vd_table tables[$];
    vd_table moved[$];
    longint unsigned ids[$][$];
    vd_lite_txn first_read;
    vd_lite_txn first_write;
    env.setup_ring(3);
    tables.push_back(new_table(2, 4'hF));
    tables.push_back(new_table(3, 4'h6, 1));
    ids.delete();
    foreach (tables[t]) begin
      longint unsigned list[$];
      fresh_ids(tables[t], 48, list);
      ids.push_back(list);
    end
    run_job(directed_job(tables, ids, 4, 0));
    expect_step("before the reset", tables, ids, 1);

    // Reset with a counter read and a register write waiting for the first cycle after it
    env.reset_left = 6;
    @(posedge env.vif.clk);
    first_read  = env.lite.post(0, REG_CNT_CACHE_HIT, 0, 0, 1);
    first_write = env.lite.post(1, REG_COAL_TIMER, 32'h0000_1357, 4'hF, 1);
    env.sb.new_epoch();
    env.producer = 0;
    env.enable_expected = 0;
    env.wdog_cycles = 100_000;
    env.row.wdog = 100_000;
    env.int_enable = 0;
    env.coal_timer = 0;
    while (env.reset_left > 0) @(posedge env.vif.clk);
    env.cycle_counter_clear = env.cycle;
    while (!first_read.done || !first_write.done) @(posedge env.vif.clk);
    env.check_first_accept(first_read, "CNT_CACHE_HIT read");
    env.check_first_accept(first_write, "COAL_TIMER write");
    vd_log::check_eq("CNT_CACHE_HIT in the first cycle after reset", first_read.rdata, 0);
    env.expect_reg(REG_COAL_TIMER, 32'h0000_1357, '1, "COAL_TIMER written in the first cycle");
    accounted = 0;
    note_abort();
    baseline = new();
    lookups_min = 0;
    lookups_max = 0;
    flushes_expected = 0;
    read_counts(baseline);
    vd_log::check(
        baseline.hit == 0 && baseline.miss == 0 && baseline.fill == 0 &&
                  baseline.evict == 0 && baseline.flush == 0,
        $sformatf("cache counters after reset: %s", baseline.text()));
    env.setup_ring(3);

    // The resident set is empty after reset, so keep is refused even on the same tables
    expect_step("same tables after the reset", tables, ids, 0);
    clone_set(tables, moved);
    moved[0].base += 64 * 4096;
    expect_step("moved table", moved, ids, 0);
    expect_step("moved table again", moved, ids, 1);
    env.final_checks();
    check_cache_totals();
  endtask
endclass

// Keep cache after an abort: never on lines from before the abort
class vd_test_cache_keep_abort extends vd_cache_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.row.lat_min = 30;
    env.row.lat_max = 90;
    env.mem.r_lat_min = 20;
    env.mem.r_lat_max = 60;
    env.max_cycles = 2_000_000;
  endfunction

  task expect_refused(string what, vd_table tables[$], longint unsigned ids[$][$]);
    vd_cache_counts earlier;
    vd_cache_counts after;
    vd_cache_counts since;
    read_counts(earlier);
    run_job(directed_job(tables, ids, 4, 1));
    read_counts(after);
    since = after.minus(earlier);
    vd_log::info($sformatf("%s: %s", what, since.text()));
    if (!cache_on()) return;
    vd_log::check_eq({what, ": flushes"}, since.flush, 1);
    vd_log::check_eq({what, ": hits on lines from before the abort"}, since.hit, 0);
  endtask

  virtual task body();
    vd_table first[$];
    vd_table second[$];
    longint unsigned ids[$][$];
    int rounds;
    rounds = env.arg("ROUNDS", 10);
    env.setup_ring(3);
    first.push_back(new_table(2, 4'hF));
    first.push_back(new_table(1, 4'h3, 1));
    ids.delete();
    foreach (first[t]) begin
      longint unsigned list[$];
      fresh_ids(first[t], 64, list);
      ids.push_back(list);
    end

    // The second set has the same table numbers and rows at other addresses
    clone_set(first, second);
    second[0].base += 64'd1 << 30;
    second[1].base += 64'd1 << 30;
    for (int round = 0; round < rounds; round++) begin
      vd_cache_counts earlier;
      vd_cache_counts after;
      vd_job loaded;
      bit queued;
      int delay;
      run_job(directed_job(first, ids, 4, round != 0));
      queued = round % 2;
      delay  = 10 * round + $urandom_range(9);
      read_counts(earlier);
      if (queued) begin
        // The second job waits behind a slow one and is aborted before its first lookup
        // More misses than slots and entries, so the slow job holds the lookups for a while
        vd_job slow;
        longint unsigned slow_ids[$][$];
        slow_ids.delete();
        foreach (first[t]) begin
          longint unsigned list[$];
          fresh_ids(first[t], 320, list);
          slow_ids.push_back(list);
        end
        env.row.lat_min = 600;
        env.row.lat_max = 700;
        slow = directed_job(first, slow_ids, 4, 1);
        env.submit(slow);
        loaded = directed_job(second, ids, 4, 0);
        env.submit(loaded);
        env.doorbell();
        wait_outstanding(8, 20_000);
        env.wait_cycles(delay);
      end else begin
        loaded = directed_job(second, ids, 4, 0);
        env.submit(loaded);
        env.doorbell();
        env.wait_cycles(delay);
      end
      abort_once();
      env.row.lat_min = 30;
      env.row.lat_max = 90;
      enable();
      read_counts(after);
      vd_log::info($sformatf(
                   "round %0d, abort %0d cycles in%s: %s",
                   round,
                   delay,
                   queued ? " behind a slow job" : "",
                   after.minus(
                       earlier
                   ).text()
                   ));
      if (cache_on()) begin
        vd_log::check(
            after.flush - earlier.flush >= 1 && after.flush - earlier.flush <= 2, $sformatf(
            "round %0d: %0d flushes around the abort", round, after.flush - earlier.flush));
      end
      note_abort();
      env.check_jobs();
      accounted = env.sb.jobs.size();

      // Same table numbers and rows as the lines that were resident, so a kept line would hit
      expect_refused($sformatf("round %0d, aborted table set with keep", round), second, ids);
      expect_refused($sformatf("round %0d, first table set with keep", round), first, ids);
    end
    env.final_checks();
  endtask
endclass

// Every line length: the fill counter shows every set of the array in use
class vd_test_cache_lines extends vd_cache_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.row.lat_min = 20;
    env.row.lat_max = 80;
    env.row.interleave_pct = 0;
    env.max_cycles = 4_000_000;
  endfunction

  // Round r holds the r-th row of every set, so the sets fill evenly
  static function void by_rounds(longint unsigned rows[$][$], int first_round, int last_round,
                                 ref longint unsigned order[$]);
    order.delete();
    for (int round = first_round; round <= last_round; round++) begin
      int shuffled[$];
      foreach (rows[i]) shuffled.push_back(i);
      shuffled.shuffle();
      foreach (shuffled[i]) order.push_back(rows[shuffled[i]][round]);
    end
  endfunction

  virtual task body();
    int extra;
    extra = env.arg("EXTRA_ROWS", 2);
    env.setup_ring(3);
    for (int line = 1; line <= 8; line++) begin
      vd_table tables[$];
      longint unsigned ids[$][$];
      longint unsigned order[$];
      longint unsigned rows[$][$];
      int chosen[$];
      int sets;
      int capacity;
      vd_cache_counts start;
      vd_cache_counts filled;
      vd_cache_counts after;
      vd_cache_counts first;
      vd_cache_counts second;
      sets = vd_cache_ref::sets(geometry_kb(), line);
      capacity = CACHE_WAYS * sets;
      tables.delete();
      tables.push_back(new_table(line, 4'hF));
      rows_in_sets(line, 0, sets, CACHE_WAYS + extra, chosen, rows);

      // Four rows in every set until all of them hit, then more rows that must evict
      by_rounds(rows, 0, CACHE_WAYS - 1, order);
      ids.delete();
      ids.push_back(order);
      read_counts(start);
      make_resident_rows(tables, ids, 16, $sformatf("line %0d, four rows a set", line));
      read_counts(filled);
      by_rounds(rows, CACHE_WAYS, CACHE_WAYS + extra - 1, order);
      ids.delete();
      ids.push_back(order);
      run_job(directed_job(tables, ids, 16, 1));
      read_counts(after);
      first  = filled.minus(start);
      second = after.minus(filled);
      vd_log::info($sformatf(
                   "line %0d, %0d sets: %s, then %s", line, sets, first.text(), second.text()));
      if (!cache_on()) continue;
      $display("MEASURE cache_lines_L%0d_occupancy %0d of %0d", line, first.fill - first.evict,
               capacity);
      vd_log::check_eq($sformatf("line %0d: valid lines (fills minus evictions)", line),
                       first.fill - first.evict, capacity);
      vd_log::check_eq($sformatf("line %0d: flushes", line), first.flush, 1);
      vd_log::check_eq($sformatf("line %0d: valid lines after more rows", line),
                       first.fill - first.evict + second.fill - second.evict, capacity);
      vd_log::check_eq($sformatf("line %0d: flushes of the kept job", line), second.flush, 0);
      vd_log::check_eq($sformatf("line %0d: hits on new rows", line), second.hit, 0);
    end
    env.final_checks();
    check_cache_totals();
  endtask
endclass

// Fills cut off by an error beat, an expiry or an abort leave their victims invalid
class vd_test_cache_cut extends vd_cache_test;
  string cut;
  function new(vd_env env, string cut);
    super.new(env);
    this.cut = cut;
  endfunction
  virtual function void configure();
    env.row.lat_min = 20;
    env.row.lat_max = 40;
    if (cut == "expiry") env.wdog_target = 400;
    env.max_cycles = 1_000_000;
  endfunction
  virtual task body();
    vd_table tables[$];
    longint unsigned rows[$][$];
    longint unsigned resident_ids[$][$];
    longint unsigned cut_ids[$][$];
    longint unsigned both_ids[$][$];
    longint unsigned list[$];
    int chosen[$];
    int sets;
    vd_cache_counts earlier;
    vd_cache_counts after;
    vd_cache_counts since;
    longint cut_evictions;
    int latency_min;
    int latency_max;
    sets = env.arg("SETS", 24);
    env.setup_ring(3);
    tables.push_back(new_table(4, 4'hF));
    rows_in_sets(4, 0, sets, CACHE_WAYS + 1, chosen, rows);

    // Four resident rows in each set, spread over the sets
    list.delete();
    for (int way = 0; way < CACHE_WAYS; way++) foreach (rows[s]) list.push_back(rows[s][way]);
    resident_ids.delete();
    resident_ids.push_back(list);
    make_resident_rows(tables, resident_ids, 8, "resident rows");

    // One more row a set, cut off after its first beat
    list.delete();
    foreach (rows[s]) begin
      longint unsigned address;
      list.push_back(rows[s][CACHE_WAYS]);
      address = tables[0].row_address(rows[s][CACHE_WAYS]);
      case (cut)
        "error":  env.row.poison[address+64] = RESP_SLVERR;
        "expiry": env.row.beat_gap[address] = 3000;
        default:  env.row.beat_gap[address] = 4000;
      endcase
    end
    cut_ids.delete();
    cut_ids.push_back(list);
    read_counts(earlier);
    if (cut == "abort") begin
      vd_job job;
      longint beats;
      vd_cache_counts aborted;
      job   = directed_job(tables, cut_ids, 4, 1);
      beats = env.row.beat_count;
      env.submit(job);
      env.doorbell();
      while (env.row.beat_count - beats < sets) @(posedge env.vif.clk);
      env.wait_cycles(20);
      read_counts(after);
      abort_once(400_000);
      enable();
      read_counts(aborted);
      since = after.minus(earlier);
      vd_log::info($sformatf("cut rows before the abort: %s", since.text()));
      if (cache_on()) vd_log::check_eq("flushes of the abort", aborted.flush - after.flush, 1);
      since = aborted.minus(earlier);
      note_abort();
      env.check_jobs();
      accounted = env.sb.jobs.size();
    end else begin
      run_job(directed_job(tables, cut_ids, 4, 1));
      read_counts(after);
      since = after.minus(earlier);
    end

    // A cut row whose first beat found the fill table full takes no victim
    vd_log::info($sformatf("cut rows (%s): %s", cut, since.text()));
    cut_evictions = since.evict;
    if (cache_on()) begin
      vd_log::check(since.evict >= 1 && since.evict <= sets, $sformatf(
                    "%0d evictions by %0d cut rows", since.evict, sets));
    end
    if (cache_on()) vd_log::check_eq("lines written by the cut fills", since.fill, 0);
    if (cache_on()) vd_log::check_eq("hits of the cut rows", since.hit, 0);
    foreach (rows[s]) begin
      longint unsigned address;
      address = tables[0].row_address(rows[s][CACHE_WAYS]);
      env.row.beat_gap.delete(address);
    end

    // Resident rows first, then the cut rows, and each victim must miss
    list.delete();
    for (int way = 0; way < CACHE_WAYS; way++) foreach (rows[s]) list.push_back(rows[s][way]);
    foreach (rows[s]) list.push_back(rows[s][CACHE_WAYS]);
    both_ids.delete();
    both_ids.push_back(list);

    // Every read of this job returns after the last lookup. A lookup compared while a first fill
    // beat of its set is in the fill pipeline misses on a valid line, and the victims' refills
    // share their sets with the spared rows.
    latency_min = env.row.lat_min;
    latency_max = env.row.lat_max;
    env.row.lat_min = 1500;
    env.row.lat_max = 1600;
    if (cut == "expiry") begin
      env.wdog_target = 100_000;
      env.write_reg(REG_WDOG_CYCLES, env.wdog_target);
    end
    read_counts(earlier);
    begin
      longint beats;
      longint early_beats;
      beats = env.row.beat_count;
      early_beats = cache_on() ? -1 : 0;
      fork
        run_job(directed_job(tables, both_ids, 8, 1));
        while (early_beats < 0) begin
          bit [31:0] hits;
          bit [31:0] misses;
          env.read_reg(REG_CNT_CACHE_HIT, hits);
          env.read_reg(REG_CNT_CACHE_MISS, misses);
          if (hits + misses - earlier.hit - earlier.miss >= list.size())
            early_beats = env.row.beat_count - beats;
        end
      join
      vd_log::check_eq("row beats returned before the last lookup", early_beats, 0);
    end
    env.row.lat_min = latency_min;
    env.row.lat_max = latency_max;
    read_counts(after);
    since = after.minus(earlier);
    vd_log::info($sformatf("resident rows after the cut: %s", since.text()));
    if (!cache_on()) begin
    end else if (cut == "abort") begin
      vd_log::check_eq("flushes after the abort", since.flush, 1);
      vd_log::check_eq("hits after the abort", since.hit, 0);
      make_resident_rows(tables, resident_ids, 8, "resident rows after the abort");
    end else begin
      vd_log::check_eq("flushes with keep", since.flush, 0);
      vd_log::check_eq("hits on the rows the cut fills spared", since.hit,
                       CACHE_WAYS * sets - cut_evictions);
    end
    env.final_checks();
  endtask
endclass

// Rows colliding in a few sets, so hits on resident rows race fills that look for victims
class vd_test_cache_race extends vd_cache_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.row.lat_min = 10;
    env.row.lat_max = 120;
    env.max_cycles  = 2_000_000;
  endfunction
  virtual task body();
    vd_table tables[$];
    longint unsigned rows[$][$];
    longint unsigned hot_rows[$];
    longint unsigned cold_rows[$];
    longint unsigned ids[$][$];
    longint unsigned list[$];
    int chosen[$];
    int sets;
    int hot;
    int cold;
    int gap;
    int poison;
    int hot_pct;
    int beats;
    int bag_len;
    vd_cache_counts earlier;
    vd_cache_counts after;
    sets = env.arg("SETS", 2);
    hot = env.arg("HOT_ROWS", CACHE_WAYS);
    cold = env.arg("COLD_ROWS", 12);
    gap = env.arg("GAP", 0);
    poison = env.arg("POISON", 0);
    hot_pct = env.arg("HOT_PCT", 75);
    beats = env.arg("ROW_BEATS", 2);
    bag_len = env.arg("BAG", 8);
    env.setup_ring(3);
    tables.push_back(new_table(beats, 4'hF));
    rows_in_sets(beats, 0, sets, hot + cold, chosen, rows);
    foreach (rows[s]) begin
      for (int i = 0; i < hot; i++) hot_rows.push_back(rows[s][i]);
      for (int i = hot; i < hot + cold; i++) begin
        longint unsigned address;
        cold_rows.push_back(rows[s][i]);
        address = tables[0].row_address(rows[s][i]);
        if (gap != 0) env.row.beat_gap[address] = gap;
        if (poison != 0) env.row.poison[address+64*(beats-1)] = RESP_SLVERR;
      end
    end
    vd_log::info($sformatf(
                 "%0d sets (first %0d), %0d hot and %0d cold rows each", sets, chosen[0], hot, cold
                 ));
    ids.delete();
    ids.push_back(hot_rows);
    if (hot <= CACHE_WAYS) make_resident_rows(tables, ids, bag_len, "hot rows");

    for (int round = 0; round < env.arg("ROUNDS", 3); round++) begin
      // With poisoned cold rows those go in bags of their own, so hot bags stay good
      list.delete();
      for (int bag = 0; bag < env.arg("BAGS", 48); bag++) begin
        bit cold_bag;
        cold_bag = poison != 0 && bag % 4 == 3;
        for (int i = 0; i < bag_len; i++) begin
          bit take_hot;
          take_hot = poison != 0 ? !cold_bag : $urandom_range(99) < hot_pct;
          if (take_hot) list.push_back(hot_rows[$urandom_range(hot_rows.size()-1)]);
          else list.push_back(cold_rows[$urandom_range(cold_rows.size()-1)]);
        end
      end
      ids.delete();
      ids.push_back(list);
      read_counts(earlier);
      run_job(directed_job(tables, ids, bag_len, 1));
      read_counts(after);
      vd_log::info($sformatf("round %0d: %s", round, after.minus(earlier).text()));
    end
    env.final_checks();
    check_cache_totals();
  endtask
endclass

// Zipf rows on the performance workload: hit rate and row port busy
class vd_test_cache_zipf extends vd_cache_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    int pooling;
    int latency;
    pooling = env.arg("POOL", 20);
    latency = env.arg("LAT", 192);
    env.knobs.samples_min = 8;
    env.knobs.samples_max = 8;
    env.knobs.features_min = 26;
    env.knobs.features_max = 26;
    env.knobs.tables_min = 26;
    env.knobs.tables_max = 26;
    env.knobs.one_table_per_feature = 1;
    env.knobs.beats_min = 2;
    env.knobs.beats_max = 2;
    env.knobs.rows_mask = 1 << 4;
    env.knobs.fixed_rows = 1 << 20;
    env.knobs.hashed_pct = 0;
    env.knobs.oor_pct = 0;
    env.knobs.repeat_pct = 0;
    env.knobs.empty_pct = 0;
    env.knobs.len_min = pooling;
    env.knobs.len_max = pooling;
    env.knobs.zipf_milli = 1050;
    env.knobs.mask_mode = MASKS_FULL;
    env.row.lat_min = latency - 64;
    env.row.lat_max = latency + 64;
    env.row.interleave_pct = 30;
    env.max_cycles = 2_000_000;
  endfunction

  // Share of rank 1 in draws against 1/H(n, s) summed directly
  task check_sampler();
    vd_zipf_ranks zipf;
    real harmonic;
    real expected;
    int ones;
    int draws;
    draws = 200_000;
    harmonic = 0.0;
    for (int k = 1; k <= env.knobs.zipf_rows; k++) harmonic += 1.0 / (real'(k) ** 1.05);
    expected = 1.0 / harmonic;
    zipf = vd_zipf_ranks::get(env.knobs.zipf_rows, 1.05);
    ones = 0;
    for (int i = 0; i < draws; i++) if (zipf.sample() == 1) ones++;
    vd_log::info($sformatf(
                 "Zipf rank 1: %.4f of draws, expected %.4f", real'(ones) / draws, expected));
    vd_log::check(real'(ones) / draws > expected * 0.95 && real'(ones) / draws < expected * 1.05,
                  "Zipf sampler's rank-1 share off by more than 5%");
  endtask

  virtual task body();
    vd_job jobs[$];
    vd_cache_counts counts;
    real busy;
    real hit_rate;
    string suffix;
    bit share;
    share = env.arg("SHARE", 1);
    if (vd_env::arg("CHECK_SAMPLER", 1) != 0) check_sampler();
    env.setup_ring(3);
    for (int j = 0; j < 5; j++) begin
      if (share && j > 0) env.knobs.shared_tables = jobs[0].tbl;
      jobs.push_back(env.make_job());
      jobs[j].control[3] = share;
      env.knobs.shared_tables.delete();
      env.submit(jobs[j]);
    end
    env.row.measure_lo = 0;
    env.row.measure_hi = 0;
    fork
      begin
        // The busy window opens at the first row AR after the second descriptor's read
        while (!jobs[1].fetched) @(posedge env.vif.clk);
        env.row.measure_hi = '1;
      end
    join_none
    env.doorbell();
    env.wait_done();
    env.final_checks();
    check_cache_totals();
    read_counts(counts);
    busy = real'(env.row.window_beats) / real'(env.row.window_last - env.row.window_start + 1);
    hit_rate = (counts.hit + counts.miss) == 0 ? 0.0 :
        real'(counts.hit) / real'(counts.hit + counts.miss);
    suffix = $sformatf("p%0d_l%0d%s", env.knobs.len_min, env.arg("LAT", 192),
                       share ? "" : "_new_tables");
    $display("MEASURE row_busy_zipf_%s %.4f", suffix, busy);
    $display("MEASURE cache_hit_rate_zipf_%s %.4f", suffix, hit_rate);
    $display("MEASURE cycles_zipf_%s %0d", suffix, env.row.window_last - env.row.window_start + 1);
    vd_log::check(busy > 0.0, "no row beats in the window");
  endtask
endclass

// Reset while the cache fills and hits, then more jobs
class vd_test_cache_reset_traffic extends vd_cache_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.knobs.samples_min = 16;
    env.knobs.samples_max = 16;
    env.knobs.features_min = 4;
    env.knobs.features_max = 4;
    env.knobs.tables_min = 4;
    env.knobs.tables_max = 4;
    env.knobs.one_table_per_feature = 1;
    env.knobs.len_min = 8;
    env.knobs.len_max = 16;
    env.knobs.rows_mask = 1 << 4;
    env.knobs.fixed_rows = 1 << 20;
    env.knobs.zipf_milli = 1050;
    env.knobs.zipf_rows = 4096;
    env.knobs.mask_mode = MASKS_FULL;
    env.knobs.keep_pct = 100;
    env.row.lat_min = 300;
    env.row.lat_max = 600;
  endfunction
  virtual task body();
    vd_lite_txn counter_read;
    vd_lite_txn write_txn;
    vd_job first;
    env.setup_ring(3);
    first = env.make_job();
    env.submit(first);
    env.knobs.shared_tables = first.tbl;
    for (int j = 0; j < 3; j++) env.submit(env.make_job());
    env.doorbell();
    while (env.sb.finished_count() < 1) env.wait_cycles(16);
    wait_outstanding(env.num_reads / 4, 20_000);
    vd_log::check(env.row.outstanding > 0, "no row reads outstanding at the reset");

    env.reset_left = 6;
    @(posedge env.vif.clk);
    counter_read = env.lite.post(0, REG_CNT_CACHE_FILL, 0, 0, 1);
    write_txn = env.lite.post(1, REG_INT_ENABLE, 32'h3, 4'hF, 1);
    env.sb.new_epoch();
    env.producer = 0;
    env.enable_expected = 0;
    env.wdog_cycles = 100_000;
    env.row.wdog = 100_000;
    env.int_enable = 0;
    env.coal_timer = 0;
    while (env.reset_left > 0) @(posedge env.vif.clk);
    env.cycle_counter_clear = env.cycle;
    while (!counter_read.done || !write_txn.done) @(posedge env.vif.clk);
    env.check_first_accept(counter_read, "CNT_CACHE_FILL read");
    env.check_first_accept(write_txn, "INT_ENABLE write");
    vd_log::check_eq("CNT_CACHE_FILL in the first cycle after reset", counter_read.rdata, 0);
    env.int_enable = 32'h3;
    env.expect_reg(REG_INT_ENABLE, 32'h3, '1, "INT_ENABLE written in the first cycle");
    accounted = 0;
    note_abort();
    read_counts(baseline);
    vd_log::check(
        baseline.hit == 0 && baseline.miss == 0 && baseline.fill == 0 &&
                  baseline.evict == 0 && baseline.flush == 0,
        $sformatf("cache counters after reset: %s", baseline.text()));

    // The same tables with keep: refused once, then kept
    env.row.lat_min = 20;
    env.row.lat_max = 100;
    env.setup_ring(3);
    for (int j = 0; j < 3; j++) begin
      env.submit(env.make_job());
      env.doorbell();
    end
    env.wait_done();
    env.final_checks();
    check_cache_totals();
  endtask
endclass

// Keep cache with an invalid table that has a nonzero mask. Such a table never takes part in
// the keep rule, neither in the job nor in the resident set.
class vd_test_cache_keep_invalid extends vd_test_cache_keep;
  function new(vd_env env);
    super.new(env);
  endfunction

  virtual task body();
    vd_table tables[$];
    vd_table changed[$];
    longint unsigned ids[$][$];
    env.setup_ring(3);

    // t0 R=2 all ways, t1 R=2 hashed ways 0-1, t2 R=8 ways 2-3 and invalid
    tables.push_back(new_table(2, 4'hF));
    tables.push_back(new_table(2, 4'h3, 1));
    tables.push_back(new_table(8, 4'hC));
    tables[2].reserved29 = 1;
    ids.delete();
    foreach (tables[t]) begin
      longint unsigned list[$];
      fresh_ids(tables[t], 32, list);
      ids.push_back(list);
    end
    baseline = new();
    run_job(directed_job(tables, ids, 4, 0));
    check_cache_totals("after the first job");
    vd_log::check_eq("resident line length without the invalid table", resident_line, 2);

    // The invalid table's R of 8 would change L, and its fields change freely
    step("invalid table with a mask", tables, ids, 1);
    clone_set(tables, changed);
    changed[2].base += 64 * 4096;
    changed[2].seed ^= 64'h5;
    changed[2].mask = 4'hF;
    step("invalid table moved", changed, ids, 1);

    // Made valid with L unchanged, it is not in the resident set, so keep is refused
    clone_set(tables, changed);
    changed[2].reserved29 = 0;
    changed[2].beats = 2;
    step("invalid table made valid", changed, ids, 0);
    step("again after the table was made valid", changed, ids, 1);

    // Invalid again while it is in the resident set
    clone_set(changed, tables);
    tables[2].reserved29 = 1;
    step("resident table made invalid", tables, ids, 1);
    env.final_checks();
    check_cache_totals();
  endtask
endclass

// A row that misses again while its first fill is in flight, after its first read closed for
// merging at its first beat or at MAX_FANOUT requests
class vd_test_cache_one_way extends vd_cache_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.row.lat_min = env.arg("LAT_MIN", 150);
    env.row.lat_max = env.arg("LAT_MAX", 200);
    env.row.interleave_pct = 0;
    env.max_cycles = 2_000_000;
  endfunction

  virtual task body();
    vd_table tables[$];
    longint unsigned rows[$][$];
    longint unsigned ids[$][$];
    longint unsigned list[$];
    vd_cache_counts earlier;
    vd_cache_counts after;
    vd_cache_counts since;
    int chosen[$];
    int sets;
    int bags;
    int gap;
    longint unsigned hot;
    sets = env.arg("SETS", 8);
    bags = env.arg("BAGS", 64);
    gap  = env.arg("GAP", 400);
    env.setup_ring(3);
    tables.push_back(new_table(2, 4'hF));
    rows_in_sets(2, 0, sets, 1, chosen, rows);

    // The hot row's second beat comes long after its first, so its fill stays in flight
    hot = rows[0][0];
    env.row.beat_gap[tables[0].row_address(hot)] = gap;

    // Every bag asks for the hot row once and for three of the others
    list.delete();
    for (int b = 0; b < bags; b++) begin
      list.push_back(hot);
      for (int i = 0; i < 3; i++) list.push_back(rows[1+(b*3+i)%(sets-1)][0]);
    end
    ids.delete();
    ids.push_back(list);
    read_counts(earlier);
    run_job(directed_job(tables, ids, 4, 0));
    read_counts(after);
    since = after.minus(earlier);
    vd_log::info($sformatf("hot row in %0d bags, %0d rows: %s", bags, sets, since.text()));
    if (cache_on()) begin
      vd_log::check(since.miss > sets, $sformatf(
                    "only %0d misses, so the hot row never missed twice", since.miss));
      vd_log::check_eq("lines filled, one for each row", since.fill, sets);
      vd_log::check_eq("evictions", since.evict, 0);
    end

    // Every row is resident once, so the same job with keep hits throughout
    env.row.beat_gap.delete(tables[0].row_address(hot));
    read_counts(earlier);
    run_job(directed_job(tables, ids, 4, 1));
    read_counts(after);
    since = after.minus(earlier);
    vd_log::info($sformatf("again with keep: %s", since.text()));
    if (cache_on()) begin
      vd_log::check_eq("misses with every row resident", since.miss, 0);
      vd_log::check_eq("fills with every row resident", since.fill, 0);
    end
    env.final_checks();
    check_cache_totals();
  endtask
endclass

// A job that changes the kept tables right behind the previous job's last lookups. The second
// job is announced once the first is resident, so its compare with the resident set is done
// before its first lookup, and its bags follow the first job's without a gap.
class vd_test_cache_keep_race extends vd_cache_test;
  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.row.lat_min = env.arg("LAT", 60);
    env.row.lat_max = env.arg("LAT", 60) + 40;
  endfunction

  virtual task body();
    vd_table first[$];
    vd_table second[$];
    longint unsigned ids[$][$];
    longint unsigned tail[$][$];
    vd_job jobs[2];
    int rows;
    rows = env.arg("ROWS", 96);
    env.setup_ring(3);
    first.push_back(new_table(2, 4'hF));
    first.push_back(new_table(2, 4'hF, 1));
    foreach (first[t]) begin
      longint unsigned list[$];
      fresh_ids(first[t], rows / 2, list);
      ids.push_back(list);
    end

    // The second job reads the same rows of a table set that moved, and asks to keep the cache
    clone_set(first, second);
    second[0].base += 64'd1 << 30;
    foreach (ids[f]) begin
      longint unsigned list[$];
      for (int i = 0; i < 16; i++) list.push_back(ids[f][i]);
      tail.push_back(list);
    end
    jobs[0] = directed_job(first, ids, 8, 0);
    jobs[1] = directed_job(second, tail, 8, env.arg("KEEP", 1));
    env.submit(jobs[0]);
    if (env.arg("LATE", 1) != 0) begin
      // The second job comes once the first is resident, so its compare is done early
      env.doorbell();
      while (env.row.ar_count == 0) @(posedge env.vif.clk);
    end
    env.submit(jobs[1]);
    env.doorbell();
    env.wait_done();
    env.final_checks();
    check_cache_totals();

    // The epoch changes two cycles after the decision starts at the second job's first lookup,
    // after the first job's last lookup has left stage 2, so the point is only logged.
    if (cache_on()) begin
      vd_log::info(
          $sformatf(
          "c_race_keep_epoch hits: %0d", vd_cover_hits::count("vd_cache_sva.c_race_keep_epoch")));
    end
  endtask
endclass

function vd_test make_cache_test(string name, vd_env env);
  vd_test_cache_mix mix;
  vd_test_cache_keep keep;
  vd_test_cache_keep_reset keep_reset;
  vd_test_cache_keep_abort keep_abort;
  vd_test_cache_lines lines;
  vd_test_cache_cut cut;
  vd_test_cache_race race;
  vd_test_cache_zipf zipf;
  vd_test_cache_reset_traffic reset_traffic;
  vd_test_cache_keep_invalid keep_invalid;
  vd_test_cache_one_way one_way;
  vd_test_cache_keep_race keep_race;
  case (name)
    "cache_keep_race": begin
      keep_race = new(env);
      return keep_race;
    end
    "cache_mix": begin
      mix = new(env);
      return mix;
    end
    "cache_keep": begin
      keep = new(env);
      return keep;
    end
    "cache_keep_reset": begin
      keep_reset = new(env);
      return keep_reset;
    end
    "cache_keep_abort": begin
      keep_abort = new(env);
      return keep_abort;
    end
    "cache_lines": begin
      lines = new(env);
      return lines;
    end
    "cache_cut_error", "cache_cut_expiry", "cache_cut_abort": begin
      cut = new(env, name.substr(10, name.len() - 1));
      return cut;
    end
    "cache_race": begin
      race = new(env);
      return race;
    end
    "cache_zipf": begin
      zipf = new(env);
      return zipf;
    end
    "cache_reset_traffic": begin
      reset_traffic = new(env);
      return reset_traffic;
    end
    "cache_keep_invalid": begin
      keep_invalid = new(env);
      return keep_invalid;
    end
    "cache_one_way": begin
      one_way = new(env);
      return one_way;
    end
    default: return null;
  endcase
endfunction
