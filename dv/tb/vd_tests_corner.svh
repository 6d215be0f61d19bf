// Error responses on the two hot rows while many bags share each read of them
class vd_test_corner_merged_error extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    int latency;
    latency = env.arg("LAT", 32);
    env.knobs.samples_min = 32;
    env.knobs.samples_max = 32;
    env.knobs.features_min = 2;
    env.knobs.features_max = 2;
    env.knobs.tables_min = 1;
    env.knobs.tables_max = 1;
    env.knobs.len_min = 2;
    env.knobs.len_max = 4;
    env.knobs.empty_pct = 0;
    env.knobs.hot_pct = 60;
    env.knobs.hot_count = 2;
    env.knobs.oor_pct = 0;
    env.row.lat_min = latency;
    env.row.lat_max = latency;
    env.row.interleave_pct = 0;
  endfunction
  virtual task body();
    int requests[longint unsigned];
    longint unsigned hottest[2];
    int best[2];
    env.setup_ring(3);
    for (int j = 0; j < 2; j++) begin
      vd_job job;
      job = env.make_job();
      env.submit(job);
      count_rows(job, requests);
    end

    // SLVERR on the first beat of the hottest row, DECERR on the last beat of the next
    best = '{0, 0};
    foreach (requests[address]) begin
      if (requests[address] > best[0]) begin
        best[1] = best[0];
        hottest[1] = hottest[0];
        best[0] = requests[address];
        hottest[0] = address;
      end else if (requests[address] > best[1]) begin
        best[1] = requests[address];
        hottest[1] = address;
      end
    end
    vd_log::check(best[1] >= 8, $sformatf("hot rows asked for %0d and %0d times", best[0], best[1]
                  ));
    env.row.poison[hottest[0]] = RESP_SLVERR;
    env.row.poison[hottest[1]+64*(env.row.row_expect[hottest[1]]-1)] = RESP_DECERR;
    vd_log::info($sformatf(
                 "poisoned rows 0x%0h (%0d requests) and 0x%0h (%0d requests)",
                 hottest[0],
                 best[0],
                 hottest[1],
                 best[1]
                 ));
    env.doorbell();
    env.wait_done();
    env.final_checks();
    vd_log::check(env.cov.error_merged_seen,
                  "no row read with an error response was wanted by two bags in flight");
  endtask

  static function void count_rows(vd_job job, ref int requests[longint unsigned]);
    for (int k = 0; k < job.bags(); k++) begin
      vd_table table_desc;
      table_desc = job.tbl[job.fmap_table[k%job.features]];
      for (int i = job.offsets[k]; i < job.offsets[k+1]; i++) begin
        longint unsigned address;
        if (vd_scoreboard::resolve_row(table_desc, job.ids[i], address)) begin
          if (requests.exists(address)) requests[address]++;
          else requests[address] = 1;
        end
      end
    end
  endfunction
endclass

// One job with an empty bag and a bag of 1,024 rows
class vd_test_corner_bag_extremes extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.knobs.samples_min = 2;
    env.knobs.samples_max = 3;
    env.knobs.features_min = 2;
    env.knobs.features_max = 3;
    env.knobs.len_max = 24;
    env.knobs.empty_pct = 25;
    env.knobs.long_pct = 25;
    env.knobs.malformed_pm = 0;
    env.max_cycles = 1_000_000;
  endfunction
  virtual task body();
    vd_job job;
    env.setup_ring(3);
    for (int attempt = 0; attempt < 64; attempt++) begin
      bit has_zero;
      bit has_max;
      job = env.make_job();
      for (int k = 0; k < job.bags(); k++) begin
        has_zero |= job.offsets[k+1] == job.offsets[k];
        has_max |= job.offsets[k+1] == job.offsets[k] + MAX_BAG;
      end
      if (has_zero && has_max) break;
    end
    env.submit(job);
    env.doorbell();
    env.wait_done();
    env.final_checks();
    vd_log::check(env.cov.corner_bag_extremes != 0,
                  "no job with an empty bag and a 1,024-row bag was checked");
  endtask
endclass

// Abort with every row read ID outstanding and rows still returning, then a checked job
class vd_test_corner_abort_full extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.knobs.samples_min = 24;
    env.knobs.samples_max = 24;
    env.knobs.features_min = 4;
    env.knobs.features_max = 4;
    env.knobs.len_min = 16;
    env.knobs.len_max = 24;
    env.knobs.long_pct = 0;
    env.knobs.oor_pct = 0;
    env.knobs.hashed_pct = 100;
    env.row.lat_min = 1500;
    env.row.lat_max = 1900;
    env.max_cycles = 400_000;
  endfunction

  // The first bag has 1,024 rows, so as the oldest bag it may take the credit reserve too
  virtual task body();
    vd_job job;
    env.setup_ring(3);
    env.knobs.samples_max = 1;
    env.knobs.samples_min = 1;
    env.knobs.features_min = 1;
    env.knobs.features_max = 1;
    env.knobs.long_pct = 100;
    job = env.make_job();
    env.submit(job);
    configure();
    for (int j = 0; j < 2; j++) env.submit(env.make_job());
    env.doorbell();
    wait_outstanding(env.num_reads, 20_000);
    vd_log::check_eq("row reads outstanding at the abort", env.row.outstanding, env.num_reads);
    abort_and_wait();
    vd_log::check(env.cov.abort_late != 0, "no row beat returned after the abort");
    vd_log::check(env.cov.corner_abort_full != 0, "abort with every read outstanding not reached");
    env.row.lat_min = 20;
    env.row.lat_max = 80;
    enable();
    env.submit(env.make_job());
    env.doorbell();
    env.wait_done();
    env.final_checks();
  endtask
endclass

// The same abort with a first bag of 1,024 distinct rows of a large table, so that as the
// oldest bag it takes every miss entry, the credit reserve included
class vd_test_corner_abort_full_oldest extends vd_test_corner_abort_full;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual task body();
    vd_job job;
    int requests[longint unsigned];
    int rows_mask;
    int repeat_pct;
    int empty_pct;
    int tables_max;
    env.setup_ring(3);

    // FIRST JOB
    rows_mask = env.knobs.rows_mask;
    repeat_pct = env.knobs.repeat_pct;
    empty_pct = env.knobs.empty_pct;
    tables_max = env.knobs.tables_max;
    env.knobs.samples_min = 1;
    env.knobs.samples_max = 1;
    env.knobs.features_min = 1;
    env.knobs.features_max = 1;
    env.knobs.tables_min = 1;
    env.knobs.tables_max = 1;
    env.knobs.long_pct = 100;
    env.knobs.empty_pct = 0;
    env.knobs.repeat_pct = 0;
    env.knobs.rows_mask = 1 << 4;
    env.knobs.fixed_rows = 1 << 20;
    job = env.make_job();
    vd_test_corner_merged_error::count_rows(job, requests);
    vd_log::check(requests.num() >= env.num_reads, $sformatf(
                  "first bag reads %0d distinct rows, fewer than NUM_READS", requests.num()));
    env.submit(job);

    // JOBS BEHIND IT
    configure();
    env.knobs.rows_mask  = rows_mask;
    env.knobs.repeat_pct = repeat_pct;
    env.knobs.empty_pct  = empty_pct;
    env.knobs.tables_max = tables_max;
    for (int j = 0; j < 2; j++) env.submit(env.make_job());
    env.doorbell();

    // ABORT AND A CHECKED JOB
    wait_outstanding(env.num_reads, 20_000);
    vd_log::check_eq("row reads outstanding at the abort", env.row.outstanding, env.num_reads);
    abort_and_wait();
    vd_log::check(env.cov.abort_late != 0, "no row beat returned after the abort");
    vd_log::check(env.cov.corner_abort_full != 0, "abort with every read outstanding not reached");
    env.row.lat_min = 20;
    env.row.lat_max = 80;
    enable();
    env.submit(env.make_job());
    env.doorbell();
    env.wait_done();
    env.final_checks();
  endtask
endclass

// Fills of one set choose victims while hits on the same set wait behind stalled writes
class vd_test_corner_evict_race extends vd_test_cache_race;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual task body();
    vd_cache_counts counts;
    super.body();
    read_counts(counts);
    vd_log::check(counts.hit != 0 && counts.evict != 0, $sformatf(
                  "no hit and eviction in one run: %s", counts.text()));
    env.cov.on_evict_race(counts.hit, counts.evict, env.arg("SETS", 2));
  endtask
endclass

// Every pooling mode, row size, indexing and policy once, one table a feature
class vd_test_cover_tables extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.knobs.samples_min = 1;
    env.knobs.samples_max = 1;
    env.knobs.features_min = 64;
    env.knobs.features_max = 64;
    env.knobs.len_min = 2;
    env.knobs.len_max = 3;
    env.knobs.empty_pct = 0;
    env.knobs.oor_pct = 30;
    env.knobs.one_table_per_feature = 1;
  endfunction
  virtual task body();
    env.setup_ring(3);
    for (int j = 0; j < 3; j++) begin
      env.knobs.shared_tables.delete();
      for (int t = 0; t < 64; t++) begin
        vd_table table_desc = new();
        int combination;
        combination = 64 * j + t;
        table_desc.rows_mask = 1 << 0;
        table_desc.region = env.alloc.table_region();
        if (!table_desc.randomize()) vd_log::error("table randomization failed");
        table_desc.mode   = 2'(combination % 4);
        table_desc.beats  = 4'((combination / 4) % 8 + 1);
        table_desc.hashed = (combination / 32) % 2;
        table_desc.policy = 2'(combination / 64);
        env.knobs.shared_tables.push_back(table_desc);
      end
      env.submit(env.make_job());
      env.doorbell();
    end
    env.knobs.shared_tables.delete();
    env.wait_done();
    env.final_checks();
  endtask
endclass

function vd_test make_corner_test(string name, vd_env env);
  vd_test_corner_merged_error merged_error;
  vd_test_corner_bag_extremes bag_extremes;
  vd_test_corner_abort_full abort_full;
  vd_test_corner_abort_full_oldest abort_full_oldest;
  vd_test_corner_evict_race evict_race;
  vd_test_cover_tables cover_tables;
  case (name)
    "corner_merged_error": begin
      merged_error = new(env);
      return merged_error;
    end
    "corner_bag_extremes": begin
      bag_extremes = new(env);
      return bag_extremes;
    end
    "corner_abort_full": begin
      abort_full = new(env);
      return abort_full;
    end
    "corner_abort_full_oldest": begin
      abort_full_oldest = new(env);
      return abort_full_oldest;
    end
    "corner_evict_race": begin
      evict_race = new(env);
      return evict_race;
    end
    "cover_tables": begin
      cover_tables = new(env);
      return cover_tables;
    end
    default: return null;
  endcase
endfunction
