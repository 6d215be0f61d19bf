// Five uniform jobs and then five Zipf jobs of the same shape, measured by the pool monitor
class vd_test_zipf_rate extends vd_test;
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
    env.knobs.mask_mode = MASKS_FULL;
    env.row.lat_min = latency - 64;
    env.row.lat_max = latency + 64;
    env.row.interleave_pct = 30;
    env.max_cycles = 4_000_000;
  endfunction

  virtual task body();
    vd_job jobs[$];
    env.setup_ring(3);
    for (int j = 0; j < 5; j++) begin
      jobs.push_back(env.make_job());
      env.submit(jobs[j]);
    end
    env.doorbell();
    env.wait_done();
    env.final_checks();

    // The Zipf jobs keep the cache across jobs, as a serving loop over fixed tables would
    env.knobs.zipf_milli = 1050;
    for (int j = 5; j < 10; j++) begin
      if (j > 5) env.knobs.shared_tables = jobs[5].tbl;
      jobs.push_back(env.make_job());
      jobs[j].control[3] = 1;
      env.knobs.shared_tables.delete();
      env.submit(jobs[j]);
    end
    env.doorbell();
    env.wait_done();
    env.final_checks();
  endtask
endclass

// One hot row in every bag of a long job, twice in every fourth bag
class vd_test_zipf_hot_row extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.knobs.samples_min = 32;
    env.knobs.samples_max = 32;
    env.knobs.features_min = 8;
    env.knobs.features_max = 8;
    env.knobs.tables_min = 1;
    env.knobs.tables_max = 1;
    env.knobs.beats_min = 2;
    env.knobs.beats_max = 2;
    env.knobs.rows_mask = 1 << 4;
    env.knobs.fixed_rows = 1 << 20;
    env.knobs.hashed_pct = 0;
    env.knobs.oor_pct = 0;
    env.knobs.repeat_pct = 0;
    env.knobs.empty_pct = 0;
    env.knobs.malformed_pm = 0;
    env.knobs.len_min = 20;
    env.knobs.len_max = 20;
    env.knobs.mask_mode = MASKS_FULL;
    env.row.lat_min = 128;
    env.row.lat_max = 256;
    env.row.interleave_pct = 30;
    env.max_cycles = 1_000_000;
  endfunction

  virtual task body();
    vd_job job;
    longint unsigned hot;
    bit [31:0] merges;
    bit [31:0] hits;
    int placed;
    env.setup_ring(3);
    job = env.make_job();
    hot = {$urandom, $urandom} % job.tbl[0].rows;
    placed = 0;
    for (int k = 0; k < job.bags(); k++) begin
      int first = job.offsets[k];
      int count = job.offsets[k+1] - job.offsets[k];
      if (count < 2) continue;
      job.ids[first+$urandom_range(count-1)] = hot;
      placed++;
      if (k % 4 == 0) begin
        int second;
        do second = first + $urandom_range(count - 1); while (job.ids[second] == hot);
        job.ids[second] = hot;
      end
    end
    vd_log::check_eq("bags holding the hot row", placed, job.bags());
    env.submit(job);
    env.doorbell();
    env.wait_done();
    env.final_checks();

    // Most requests of the hot row merge into a read in flight or hit
    env.read_reg(REG_CNT_MERGES, merges);
    env.read_reg(REG_CNT_CACHE_HIT, hits);
    vd_log::info(
        $sformatf(
        "hot row %0d: %0d merges, %0d cache hits over %0d bags", hot, merges, hits, job.bags()));
    vd_log::check(merges + hits >= job.bags() / 2, $sformatf(
                  "hot row shared by %0d merges and hits, fewer than half the %0d bags",
                  merges + hits,
                  job.bags()
                  ));
  endtask
endclass

function vd_test make_zipf_test(string name, vd_env env);
  vd_test_zipf_rate rate;
  vd_test_zipf_hot_row hot_row;
  case (name)
    "zipf_rate": begin
      rate = new(env);
      return rate;
    end
    "zipf_hot_row": begin
      hot_row = new(env);
      return hot_row;
    end
    default: return null;
  endcase
endfunction
