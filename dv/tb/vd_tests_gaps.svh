// PER-JOB TOTALS
class vd_job_totals;
  longint bags;
  longint items;
  longint requests;
  longint sat;
  longint causes[NUM_CAUSES];

  // Bags, items, row requests and causes of a job the scoreboard has evaluated
  static function vd_job_totals from_job(vd_job job);
    vd_job_totals totals = new();
    if (!job.evaluated) return totals;
    totals.bags = job.bags();
    for (int k = 0; k < job.bags(); k++) begin
      vd_table table_desc;
      int table_number;
      table_number = job.fmap_table[k%job.features];
      for (int c = 0; c < NUM_CAUSES; c++) totals.causes[c] += job.status_words[k][c];
      totals.sat += job.status_words[k][31:16];
      if (!vd_job_totals::validated(job, k)) continue;
      table_desc = job.tbl[table_number];
      totals.items += job.offsets[k+1] - job.offsets[k];
      for (int i = job.offsets[k]; i < job.offsets[k+1]; i++) begin
        longint unsigned address;
        if (vd_scoreboard::resolve_row(table_desc, job.ids[i], address)) totals.requests++;
      end
    end
    return totals;
  endfunction

  // A bag that passed offset and table validation, so its IDs are read
  static function bit validated(vd_job job, int k);
    int table_number;
    table_number = job.fmap_table[k%job.features];
    if (table_number >= job.tables) return 0;
    if (!job.feature_table_ok(k % job.features)) return 0;
    if (job.offsets[k+1] < job.offsets[k] || job.offsets[k+1] > job.num_ids) return 0;
    return job.offsets[k+1] - job.offsets[k] <= MAX_BAG;
  endfunction
endclass

// Register value within a range, for counters whose clearing edge the host cannot see exactly
task automatic expect_range(vd_env env, bit [11:0] address, longint low, longint high, string name);
  bit [31:0] value;
  env.read_reg(address, value);
  vd_log::check(longint'(value) >= low && longint'(value) <= high, $sformatf(
                "%s: %0d outside %0d to %0d", name, value, low, high));
endtask

// Row port bandwidth at one parameter corner, checked where the read IDs can carry the target
class vd_test_bandwidth_corner extends vd_test_bandwidth;
  function new(vd_env env);
    super.new(env);
  endfunction

  virtual task body();
    vd_job jobs[$];
    real busy;
    real target;
    real bound;
    int latency;
    int beats;
    string name;
    latency = env.arg("LAT", 192);
    beats   = env.knobs.beats_min;
    env.setup_ring(3);
    for (int j = 0; j < 5; j++) begin
      jobs.push_back(env.make_job());
      env.submit(jobs[j]);
    end
    env.row.measure_lo = jobs[1].tbl[0].region;
    env.row.measure_hi = jobs[4].tbl[25].region + (64'd1 << 42);
    env.doorbell();
    env.wait_done();
    busy = real'(env.row.window_beats) / real'(env.row.window_last - env.row.window_start + 1);
    target = (latency >= 400) ? 0.80 : 0.88;

    // Little's law: each read holds its ID for at least the latency and its beats
    bound = real'(env.num_reads) * beats / real'(latency + beats);
    name = $sformatf("row_busy_s%0d_r%0d_p%0d_l%0d", env.num_slots, env.num_reads,
                     env.knobs.len_min, latency);
    $display("MEASURE %s %.4f", name, busy);
    $display("MEASURE %s_bound %.4f", name, bound > 1.0 ? 1.0 : bound);
    vd_log::check(busy <= bound + 0.01, $sformatf(
                  "%s %.4f above the bound %.4f of %0d reads", name, busy, bound, env.num_reads));
    if (bound >= target)
      vd_log::check(busy >= target, $sformatf("%s %.4f below the target %.2f", name, busy, target));
    else
      vd_log::info($sformatf(
                   "%s: %0d reads carry at most %.2f of the port at this latency, below the target",
                   name,
                   env.num_reads,
                   bound
                   ));
    env.final_checks();
  endtask
endclass

// Ring indices through 2^16, with failed descriptors up to the wrap and real jobs across it
class vd_test_ring_wrap extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.knobs.samples_max = 2;
    env.knobs.features_max = 3;
    env.knobs.len_max = 6;
    env.max_cycles = 8_000_000;
  endfunction

  task wait_consumer(bit [15:0] target, longint limit);
    bit [31:0] value;
    bit [15:0] previous;
    longint start;
    start = env.cycle;
    env.read_reg(REG_CONSUMER, value);
    previous = value[15:0];
    while (value[15:0] != target && env.cycle - start < limit) begin
      env.wait_cycles(512);
      env.read_reg(REG_CONSUMER, value);
      vd_log::check(
          16'(value[15:0] - previous) <= 16'(target - previous), $sformatf(
          "CONSUMER went from %0d to %0d, past the doorbell %0d", previous, value[15:0], target));
      previous = value[15:0];
    end
    vd_log::check_eq("CONSUMER after the bulk", value[15:0], target);
  endtask

  virtual task body();
    int bulk;
    int consumed;
    int coal_limit;
    longint unsigned ring_lo;
    bit [31:0] value;
    bulk = 65536 - env.arg("BEFORE_WRAP", 2);
    coal_limit = bulk + 1 > 65535 ? 65535 : bulk + 1;

    // The completion count climbs to the largest COAL_COUNT through the bulk and the next job
    env.write_reg(REG_COAL_COUNT, coal_limit);

    // BULK OF FAILED DESCRIPTORS
    // Each one is consumed with no record and no other transfer, so the engine runs through
    // the index space at a few cycles a job
    env.mem.r_lat_min = 1;
    env.mem.r_lat_max = 3;
    env.sb.stream_reads_checked = 0;
    env.setup_ring(15);
    ring_lo = env.ring_base;
    env.mem.add_error_range(ring_lo, ring_lo + (128 << 15), 1, 0);
    consumed = 0;
    while (consumed < bulk) begin
      int step;
      step = bulk - consumed > 32767 ? 32767 : bulk - consumed;
      env.producer += 16'(step);
      env.write_reg(REG_DOORBELL, env.producer);
      env.expect_reg(REG_DOORBELL, env.producer, 32'hFFFF, "DOORBELL");
      wait_consumer(env.producer, 64 * step + 10_000);
      consumed += step;
    end
    env.wait_idle();
    vd_log::info($sformatf("%0d failed descriptors consumed by cycle %0d", bulk, env.cycle));
    env.expect_reg(REG_CNT_JOBS, bulk, '1, "CNT_JOBS after the bulk");
    env.expect_reg(REG_ERR_DESC_FETCH, bulk, '1, "ERR_DESC_FETCH after the bulk");
    env.expect_reg(REG_INT_STATUS, 1 << INT_JOB_ERROR, 1 << INT_JOB_ERROR, "INT_STATUS.JOB_ERROR");
    env.expect_reg(REG_INT_STATUS, 0, 1 << INT_JOB_DONE, $sformatf(
                   "INT_STATUS.JOB_DONE after %0d completions, COAL_COUNT %0d", bulk, coal_limit));
    env.read_reg(REG_CNT_BUSY, value);
    vd_log::info($sformatf("CNT_BUSY %0d after the bulk", value));
    env.sb.jobs_recorded += bulk;
    env.sb.desc_fetch_jobs += bulk;
    env.sb.any_error_job = 1;
    env.mem.err_ranges.delete();
    env.mem.r_lat_min = 6;
    env.mem.r_lat_max = 30;
    env.sb.stream_reads_checked = 1;

    // ACROSS THE WRAP
    // The same ring of 2^15 entries, so slot 32767 is followed by slot 0
    env.submit(env.make_job());
    env.doorbell();
    env.wait_done();
    if (bulk + 1 == coal_limit) begin
      env.expect_reg(
          REG_INT_STATUS, 1 << INT_JOB_DONE, 1 << INT_JOB_DONE, $sformatf(
          "INT_STATUS.JOB_DONE after completion %0d, COAL_COUNT %0d", bulk + 1, coal_limit));
    end
    env.write_reg(REG_INT_STATUS, 1 << INT_JOB_DONE);
    env.write_reg(REG_COAL_COUNT, 1);
    env.submit(env.make_job());
    env.doorbell();
    env.wait_done();
    vd_log::check_eq("producer index after the wrap", env.producer, 0);
    env.expect_reg(REG_CONSUMER, 0, 32'hFFFF, "CONSUMER after the job at 65535");

    // a doorbell that wraps while jobs are in flight, then a ring of eight
    env.submit(env.make_job());
    env.doorbell();
    for (int j = 0; j < 6; j++) env.submit(env.make_job());
    env.doorbell();
    env.wait_done();
    env.setup_ring(3, 0);
    for (int j = 0; j < 3; j++) env.submit(env.make_job());
    env.doorbell();
    env.wait_done();
    env.final_checks();
    vd_log::check(env.sb.jobs_recorded > 65536, $sformatf(
                  "CNT_JOBS checked at %0d, not above 2^16", env.sb.jobs_recorded));
  endtask
endclass

// CONTROL.CLR_COUNTERS while jobs run
class vd_test_clear_live extends vd_test;
  longint ar_at[longint];
  longint beats_at[longint];
  longint hold_at[longint];

  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.knobs.samples_min = 6;
    env.knobs.samples_max = 8;
    env.knobs.features_min = 3;
    env.knobs.features_max = 4;
    env.knobs.len_min = 6;
    env.knobs.len_max = 20;
    env.knobs.malformed_pm = 80;
    env.knobs.oor_pct = 20;
    env.knobs.policy_mask = 1 << POLICY_ERROR | 1 << POLICY_ZERO;
    env.row.lat_min = 100;
    env.row.lat_max = 220;
    env.row.r_stall_pct = 20;
  endfunction

  // Model counts sampled at every cycle around the clear
  task sample_counts(int cycles);
    repeat (cycles) begin
      @(posedge env.vif.clk);
      ar_at[env.cycle] = env.row.ar_count;
      beats_at[env.cycle] = env.row.beat_count;
      hold_at[env.cycle] = env.row.hold_count;
    end
  endtask

  function longint at(const ref longint counts[longint], input longint cycle);
    if (counts.exists(cycle)) return counts[cycle];
    vd_log::error($sformatf("no model count sampled at cycle %0d", cycle));
    return 0;
  endfunction

  virtual task body();
    vd_job first;
    vd_job later[$];
    vd_lite_txn txn;
    longint clear_cycle;
    longint early;
    longint late;
    vd_job_totals most;
    vd_job_totals least;
    bit [31:0] value;
    int margin;
    margin = 4;

    // COUNTERS HOLD A FINISHED JOB
    env.setup_ring(3);
    first = env.make_job();
    env.submit(first);
    env.doorbell();
    env.wait_done();
    env.check_jobs();
    env.check_counters();

    // CLEAR WHILE FOUR JOBS RUN
    for (int j = 0; j < 4; j++) begin
      later.push_back(env.make_job());
      env.submit(later[j]);
    end
    env.doorbell();
    wait_outstanding(24, 20_000);
    vd_log::check(env.row.outstanding > 0, "no row read outstanding at the clear");
    sample_counts(margin + 1);
    txn =
        env.lite.post(1, REG_CONTROL, (1 << CONTROL_ENABLE) | (1 << CONTROL_CLR_COUNTERS), 4'hF, 1);
    while (txn.accept_cycle < 0) sample_counts(1);
    clear_cycle = txn.accept_cycle;
    sample_counts(2 * margin);
    early = clear_cycle - margin;
    late  = clear_cycle + margin;
    vd_log::info($sformatf(
                 "CLR_COUNTERS accepted at cycle %0d, %0d row reads outstanding",
                 clear_cycle,
                 env.row.outstanding
                 ));
    env.wait_done();
    env.check_jobs();

    // BUS COUNTERS WITHIN THE CLEARING EDGE
    expect_range(env, REG_CNT_ROW_AR, env.row.ar_count - at(ar_at, late), env.row.ar_count - at(
                 ar_at, early), "CNT_ROW_AR after a live clear");
    expect_range(env, REG_CNT_ROW_BEATS, env.row.beat_count - at(beats_at, late),
                 env.row.beat_count - at(beats_at, early), "CNT_ROW_BEATS after a live clear");
    expect_range(env, REG_CNT_ROW_HOLD, env.row.hold_count - at(hold_at, late),
                 env.row.hold_count - at(hold_at, early), "CNT_ROW_HOLD after a live clear");

    // JOB AND BAG COUNTERS WITHIN BOUNDS
    // The lower bound takes the jobs fetched after the clear, the upper one those recorded after it
    most  = new();
    least = new();
    foreach (later[j]) begin
      vd_job_totals totals;
      vd_log::check(
          later[j].record_aw_cycle > late, $sformatf(
          "job %0d recorded before the clear; the test expected it in flight", later[j].index));
      totals = vd_job_totals::from_job(later[j]);
      most.bags += totals.bags;
      most.items += totals.items;
      most.requests += totals.requests;
      most.sat += totals.sat;
      for (int c = 0; c < NUM_CAUSES; c++) most.causes[c] += totals.causes[c];
      if (later[j].desc_ar_cycle > late) begin
        least.bags += totals.bags;
        least.items += totals.items;
        least.sat += totals.sat;
        for (int c = 0; c < NUM_CAUSES; c++) least.causes[c] += totals.causes[c];
      end
    end
    vd_log::check(least.bags != 0, "every job was fetched before the clear");
    env.expect_reg(REG_CNT_JOBS, later.size(), '1, "CNT_JOBS after a live clear");
    expect_range(env, REG_CNT_BAGS, least.bags, most.bags, "CNT_BAGS after a live clear");
    expect_range(env, REG_CNT_ITEMS, least.items, most.items, "CNT_ITEMS after a live clear");
    expect_range(env, REG_CNT_MERGES, 0, most.requests, "CNT_MERGES after a live clear");
    expect_range(env, REG_ERR_SAT, least.sat, most.sat, "ERR_SAT after a live clear");
    for (int c = 0; c < NUM_CAUSES; c++) begin
      if (c == CAUSE_ROW_QPARAM && !env.sb.formats_seen) continue;
      if (c == CAUSE_BAD_IDS && !env.sb.packed_seen) continue;
      expect_range(env, cause_register(c), least.causes[c], most.causes[c], $sformatf(
                   "cause %0d counter after a live clear", c));
    end
    for (bit [11:0] address = REG_ERR_BAD_DESC; address <= REG_ERR_RECORD; address += 4) begin
      if (address != REG_ERR_SAT)
        env.expect_reg(address, 0, '1, $sformatf("counter 0x%03h after a live clear", address));
    end

    // A job is in flight from the clear to the last record
    env.read_reg(REG_CNT_BUSY, value);
    vd_log::check(
        longint'(value) >= later[later.size()-1].record_aw_cycle - late &&
            longint'(value) <= env.cycle - early,
        $sformatf(
        "CNT_BUSY %0d, expected %0d to %0d",
        value,
        later[later.size()-1].record_aw_cycle - late,
        env.cycle - early
        ));
    env.sb.check_areas();
    env.check_status_and_irq();
  endtask
endclass

// CONTROL.ENABLE cleared while jobs run, then set again
class vd_test_disable_live extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.knobs.samples_min = 6;
    env.knobs.samples_max = 8;
    env.knobs.features_min = 3;
    env.knobs.features_max = 4;
    env.knobs.len_min = 6;
    env.knobs.len_max = 20;
    env.row.lat_min = 300;
    env.row.lat_max = 500;
  endfunction

  virtual task body();
    vd_lite_txn txn;
    longint clear_cycle;
    bit [31:0] status;
    bit [31:0] consumer;
    int fetched;
    int finished;
    longint start;

    // CLEAR ENABLE UNDER TRAFFIC
    env.setup_ring(3);
    for (int j = 0; j < 6; j++) env.submit(env.make_job());
    env.doorbell();
    wait_outstanding(16, 20_000);
    txn = env.lite.post(1, REG_CONTROL, 0, 4'hF, 1);
    while (txn.accept_cycle < 0) @(posedge env.vif.clk);
    clear_cycle = txn.accept_cycle;
    env.enable_expected = 0;
    while (!txn.done) @(posedge env.vif.clk);
    fetched = 0;
    foreach (env.sb.jobs[j]) if (env.sb.jobs[j].fetched) fetched++;
    vd_log::info($sformatf("ENABLE cleared at cycle %0d with %0d jobs fetched", clear_cycle, fetched
                 ));

    // the fetched jobs finish, and no other is fetched
    start = env.cycle;
    do begin
      env.wait_cycles(64);
      env.read_reg(REG_STATUS, status);
    end while (status[STATUS_BUSY] && env.cycle - start < 200_000);
    env.wait_cycles(2000);
    env.read_reg(REG_STATUS, status);
    vd_log::check_eq("STATUS.BUSY with ENABLE clear", status[STATUS_BUSY], 0);
    vd_log::check_eq("STATUS.ENABLED with ENABLE clear", status[STATUS_ENABLED], 0);
    vd_log::check_eq("STATUS.IDLE with ENABLE clear", status[STATUS_IDLE], 1);
    finished = env.sb.finished_count();
    foreach (env.sb.jobs[j]) begin
      vd_job job = env.sb.jobs[j];
      if (job.fetched) begin
        vd_log::check(job.desc_ar_cycle <= clear_cycle + 4, $sformatf(
                      "job %0d fetched at cycle %0d, after ENABLE was cleared at %0d",
                      job.index,
                      job.desc_ar_cycle,
                      clear_cycle
                      ));
        vd_log::check(job.record_seen, $sformatf(
                      "job %0d was in flight when ENABLE was cleared and never finished", job.index
                      ));
      end
    end
    env.read_reg(REG_CONSUMER, consumer);
    vd_log::check_eq("CONSUMER with ENABLE clear", consumer[15:0], finished);
    vd_log::check(finished < env.sb.jobs.size(), "every job finished before ENABLE was cleared");

    // ENABLE SET AGAIN
    enable();
    env.wait_done();

    // clear and set again in quick succession under traffic
    for (int j = 0; j < 3; j++) env.submit(env.make_job());
    env.doorbell();
    wait_outstanding(8, 20_000);
    env.write_reg(REG_CONTROL, 0, 4'hF, 1);
    env.write_reg(REG_CONTROL, 1 << CONTROL_ENABLE, 4'hF, 1);
    env.enable_expected = 1;
    env.wait_done();
    env.final_checks();
  endtask
endclass

// One job of the largest sample count, one feature and bags of zero to two IDs
class vd_test_big_job extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.knobs.samples_min = 65535;
    env.knobs.samples_max = 65535;
    env.knobs.features_min = 1;
    env.knobs.features_max = 1;
    env.knobs.tables_min = 1;
    env.knobs.tables_max = 1;
    env.knobs.len_min = 0;
    env.knobs.len_max = 2;
    env.knobs.empty_pct = 50;
    env.knobs.beats_min = 1;
    env.knobs.beats_max = 1;
    env.knobs.oor_pct = 5;
    env.row.lat_min = 20;
    env.row.lat_max = 60;
    env.max_cycles = 4_000_000;
  endfunction

  // CNT_BUSY read while the job runs grows by exactly the cycles between the reads
  task watch_busy(vd_job job);
    vd_lite_txn txn;
    longint previous_cycle;
    longint previous_value;
    int pairs;
    int carries;
    previous_cycle = -1;
    pairs = 0;
    carries = 0;
    while (!(job.desc_r_cycle >= 0 && env.cycle > job.desc_r_cycle + 200)) env.wait_cycles(16);
    while (job.record_aw_cycle < 0) begin
      txn = env.lite.post(0, REG_CNT_BUSY, 0, 0, 1);
      while (!txn.done) @(posedge env.vif.clk);
      if (job.record_aw_cycle >= 0) break;
      if (previous_cycle >= 0) begin
        vd_log::check_eq($sformatf(
                         "CNT_BUSY growth from cycle %0d to %0d", previous_cycle, txn.accept_cycle),
                         longint'(txn.rdata) - previous_value, txn.accept_cycle - previous_cycle);
        pairs++;
        if ((longint'(txn.rdata) >> 16) != (previous_value >> 16)) carries++;
      end
      previous_cycle = txn.accept_cycle;
      previous_value = txn.rdata;
      env.wait_cycles(2000 + $urandom_range(500));
    end
    vd_log::info(
        $sformatf(
        "CNT_BUSY read %0d times in pairs during the job, %0d across a 2^16 step", pairs, carries));
    vd_log::check(pairs > 0, "CNT_BUSY never read twice while the job ran");
  endtask

  virtual task body();
    vd_job job;
    env.knobs.samples_min = env.arg("SAMPLES", 65535);
    env.knobs.samples_max = env.knobs.samples_min;
    env.setup_ring(2);
    job = env.make_job();
    env.submit(job);
    env.doorbell();
    watch_busy(job);
    env.wait_done();
    vd_log::info($sformatf(
                 "one job of %0d bags took %0d cycles",
                 env.sb.jobs[0].bags(),
                 env.sb.jobs[0].record_b_cycle - env.sb.jobs[0].desc_ar_cycle
                 ));
    env.final_checks();
  endtask
endclass

// Each offset, ID and weight block read once per job, and no block of bags that read nothing
class vd_test_read_once extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.knobs.samples_min = 8;
    env.knobs.samples_max = 16;
    env.knobs.features_min = 3;
    env.knobs.features_max = 6;
    env.knobs.len_min = 0;
    env.knobs.len_max = 40;
    env.knobs.malformed_pm = 30;
    env.knobs.bad_table_pct = 10;
    env.knobs.size_mismatch_pct = 5;
    env.knobs.repeat_pct = 20;
    env.knobs.hot_pct = 10;
    env.mem.r_interleave_pct = 30;
    env.mem.ar_stall_pct = 20;
  endfunction

  function int reads(longint unsigned block, int stream);
    longint unsigned key;
    key = block * 16 + stream;
    return env.mem.read_count.exists(key) ? env.mem.read_count[key] : 0;
  endfunction

  // Blocks of one array against the bags that need them
  function void check_array(vd_job job, int stream, string name, int users[longint unsigned],
                            longint unsigned lo, longint unsigned hi, ref int once, ref int shared);
    for (longint unsigned block = lo >> 5; block <= (hi - 1) >> 5; block++) begin
      int count;
      int need;
      count = reads(block, stream);
      need  = users.exists(block) ? users[block] : 0;
      if (need == 1) once++;
      if (need > 1) shared++;
      vd_log::check(count <= need && (need != 1 || count == 1), $sformatf(
                    "job %0d: %s block at 0x%0h read %0d times, needed by %0d bags",
                    job.index,
                    name,
                    block << 5,
                    count,
                    need
                    ));
    end
  endfunction

  function void check_job(vd_job job);
    int id_users[longint unsigned];
    int weight_users[longint unsigned];
    int once;
    int shared;
    longint unsigned last_block;
    if (job.desc_bad() || !job.evaluated) return;

    // offsets: every block exactly once
    for (
        longint unsigned block = job.offsets_addr >> 5;
        block <= (job.offsets_addr + 4 * job.bags() + 3) >> 5;
        block++
    ) begin
      vd_log::check(reads(block, STREAM_OFFSETS) == 1, $sformatf(
                    "job %0d: offset block at 0x%0h read %0d times",
                    job.index,
                    block << 5,
                    reads(
                        block, STREAM_OFFSETS
                    )
                    ));
    end

    // IDs and weights: by the bags that read them
    for (int k = 0; k < job.bags(); k++) begin
      longint unsigned previous;
      bit weighted;
      if (!vd_job_totals::validated(job, k) || job.offsets[k+1] == job.offsets[k]) continue;
      weighted = job.tbl[job.fmap_table[k%job.features]].mode == MODE_WEIGHTED;
      previous = '1;
      for (int i = job.offsets[k]; i < job.offsets[k+1]; i++) begin
        longint unsigned block;
        block = (job.ids_addr + 8 * i) >> 5;
        if (block != previous) id_users[block] = id_users.exists(block) ? id_users[block] + 1 : 1;
        previous = block;
      end
      if (!weighted) continue;
      previous = '1;
      for (int i = job.offsets[k]; i < job.offsets[k+1]; i++) begin
        longint unsigned block;
        block = (job.weights_addr + i) >> 5;
        if (block != previous)
          weight_users[block] = weight_users.exists(block) ? weight_users[block] + 1 : 1;
        previous = block;
      end
    end
    once   = 0;
    shared = 0;
    if (job.num_ids != 0) begin
      check_array(job, STREAM_IDS, "ID", id_users, job.ids_addr, job.ids_addr + 8 * job.num_ids,
                  once, shared);
      check_array(job, STREAM_WEIGHTS, "weight", weight_users, job.weights_addr,
                  job.weights_addr + job.num_ids, once, shared);
    end
    vd_log::info($sformatf(
                 "job %0d: %0d ID and weight blocks of one bag, %0d shared", job.index, once, shared
                 ));
  endfunction

  virtual task body();
    env.setup_ring(3);
    env.run_jobs(env.arg("JOBS", 4));
    env.wait_done();
    env.final_checks();
    foreach (env.sb.jobs[j]) check_job(env.sb.jobs[j]);
  endtask
endclass

// Read IDs reissued to another row just as the old row is asked for again
class vd_realloc_watch extends vd_row_watch;
  int window = 10;
  bit done_valid[256];
  longint done_cycle[256];
  longint unsigned done_row[256];
  longint reissue_cycle[256];
  longint row_done_cycle[longint unsigned];
  int row_done_id[longint unsigned];
  longint row_again_cycle[longint unsigned];
  int reissues;
  int races;
  longint min_gap = -1;

  // A race is a row's read ending, its ID going to another row and the row read again, all close
  virtual function void on_read(int id, longint unsigned address, longint cycle);
    if (done_valid[id] && done_row[id] != address && (min_gap < 0 || cycle - done_cycle[id] < min_gap))
      min_gap = cycle - done_cycle[id];
    if (done_valid[id] && done_row[id] != address && reissue_cycle[id] < 0 &&
        cycle - done_cycle[id] <= window) begin
      reissues++;
      reissue_cycle[id] = cycle;
      if (row_done_id[done_row[id]] == id && row_again_cycle[done_row[id]] >= 0) races++;
    end
    if (row_done_cycle.exists(
            address
        ) && row_again_cycle[address] < 0 && cycle - row_done_cycle[address] <= window) begin
      row_again_cycle[address] = cycle;
      if (row_done_id[address] != id && reissue_cycle[row_done_id[address]] >= 0) races++;
    end
  endfunction

  virtual function void on_done(int id, longint unsigned address, longint cycle);
    done_valid[id] = 1;
    done_cycle[id] = cycle;
    done_row[id] = address;
    reissue_cycle[id] = -1;
    row_done_cycle[address] = cycle;
    row_done_id[address] = id;
    row_again_cycle[address] = -1;
  endfunction
endclass

class vd_test_merge_realloc extends vd_test;
  vd_realloc_watch watch;

  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    int latency;
    latency = env.arg("LAT", 32);
    env.knobs.samples_min = 48;
    env.knobs.samples_max = 48;
    env.knobs.features_min = 2;
    env.knobs.features_max = 2;
    env.knobs.tables_min = 1;
    env.knobs.tables_max = 1;
    env.knobs.len_min = 8;
    env.knobs.len_max = 16;
    env.knobs.empty_pct = 0;
    env.knobs.hot_pct = env.arg("HOT", 35);
    env.knobs.hot_count = 3;

    // Bags of 1,024 IDs take the oldest bag's reserve, so every read ID is in use and a freed
    // one goes straight to the next row
    env.knobs.long_pct = 10;
    env.knobs.oor_pct = 0;
    env.knobs.hashed_pct = 0;
    env.knobs.rows_mask = 1 << 4;
    env.knobs.beats_max = 1;
    env.row.lat_min = latency;
    env.row.lat_max = latency;
    env.row.interleave_pct = 0;
  endfunction

  virtual task body();
    watch = new();
    watch.window = env.arg("WINDOW", 10);
    env.row.watch = watch;
    env.setup_ring(3);
    for (int j = 0; j < env.arg("JOBS", 3); j++) env.submit(env.make_job());
    env.doorbell();
    env.wait_done();
    env.final_checks();
    vd_log::info($sformatf(
                 "read IDs reissued to another row within %0d cycles: %0d, with the old row read again meanwhile: %0d, shortest reissue %0d cycles",
                 watch.window,
                 watch.reissues,
                 watch.races,
                 watch.min_gap
                 ));
    vd_log::check(watch.races > 0, "no request for a row met the reissue of its read ID");
  endtask
endclass

// Reset alone under traffic of every unit, then the same jobs again over changed row data
class vd_test_reset_units extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.knobs.samples_min = 16;
    env.knobs.samples_max = 16;
    env.knobs.features_min = 4;
    env.knobs.features_max = 4;
    env.knobs.len_min = 8;
    env.knobs.len_max = 16;
    env.knobs.hot_pct = 30;
    env.knobs.hot_count = 2;
    env.row.lat_min = 300;
    env.row.lat_max = 600;
  endfunction

  // Copy of a job's inputs with none of its run state
  function vd_job rerun(vd_job old);
    vd_job job;
    job = new old;
    job.fetched = 0;
    job.desc_ar_cycle = -1;
    job.desc_r_cycle = -1;
    job.record_aw_cycle = -1;
    job.record_offer_cycle = -1;
    job.last_b_cycle = -1;
    job.record_w_cycle = -1;
    job.record_b_cycle = -1;
    job.writes_open = 0;
    job.writes_total = 0;
    job.write_err = 0;
    job.record_err = 0;
    job.record_seen = 0;
    job.dropped = 0;
    job.checked = 0;
    job.status_words.delete();
    job.evaluated = 0;
    job.desc_err  = 0;
    job.table_err = 0;
    return job;
  endfunction

  virtual task body();
    vd_job earlier[$];
    vd_lite_txn read_txn;
    vd_lite_txn write_txn;
    int wait_reads;
    bit first_doorbell;
    first_doorbell = env.arg("FIRST_DOORBELL", 0);

    // EVERY TABLE CACHED AND KEPT
    env.setup_ring(3);
    for (int j = 0; j < 3; j++) begin
      vd_job job;
      job = env.make_job();
      foreach (job.tbl[t]) job.tbl[t].mask = 4'($urandom_range(15, 1));
      job.control[3] = 1;
      earlier.push_back(job);
      env.submit(job);
    end
    env.doorbell();
    wait_reads = env.arg("RESET_AT_READS", env.num_reads / 2);
    wait_outstanding(wait_reads, 20_000);
    vd_log::check(env.row.outstanding > 0, "no row reads outstanding at the reset");

    // RESET WITH ACCESSES WAITING FOR ITS FIRST CYCLE
    // Row data changes while the engine is in reset, so a line kept across the reset reads wrong
    env.reset_left = 6;
    @(posedge env.vif.clk);
    read_txn = env.lite.post(0, REG_ID, 0, 0, 1);
    if (first_doorbell) write_txn = env.lite.post(1, REG_DOORBELL, earlier.size(), 4'hF, 1);
    else write_txn = env.lite.post(1, REG_WDOG_CYCLES, 32'h0001_2345, 4'hF, 1);
    vd_ref::row_salt = vd_ref::row_salt ^ 64'h0F1E_2D3C_4B5A_6978;
    env.sb.new_epoch();
    env.producer = 0;
    env.enable_expected = 0;
    env.int_enable = 0;
    env.coal_timer = 0;
    env.wdog_cycles = 100_000;
    env.row.wdog = 100_000;
    env.row.lat_min = 20;
    env.row.lat_max = 120;

    // the ring and ENABLE follow the doorbell while the sweep runs
    if (first_doorbell) begin
      longint unsigned base;
      base = env.alloc.take(128 << 3, 128, 4096);
      env.ring_base = base;
      env.ring_log2 = 3;
      env.sb.ring_base = base;
      env.sb.ring_log2 = 3;
      void'(env.lite.post(1, REG_RING_BASE_LO, base[31:0], 4'hF, 0));
      void'(env.lite.post(1, REG_RING_BASE_HI, base[63:32], 4'hF, 0));
      void'(env.lite.post(1, REG_RING_LOG2, 3, 4'hF, 0));
      void'(env.lite.post(1, REG_CONTROL, 1 << CONTROL_ENABLE, 4'hF, 0));
      foreach (earlier[j]) env.submit(rerun(earlier[j]));
      env.sb.visible = earlier.size();
    end
    while (env.reset_left > 0) @(posedge env.vif.clk);
    env.cycle_counter_clear = env.cycle;
    while (!read_txn.done || !write_txn.done) @(posedge env.vif.clk);
    vd_log::check_eq("ID read in the first cycle after reset", read_txn.rdata, ID_VALUE);
    env.check_first_accept(read_txn, "ID read");
    env.check_first_accept(write_txn, first_doorbell ? "doorbell" : "WDOG_CYCLES write");

    // THE SAME JOBS AGAIN, ASKING TO KEEP THE CACHE
    if (first_doorbell) begin
      env.enable_expected = 1;
    end else begin
      env.wdog_cycles = 32'h0001_2345;
      env.wdog_target = env.wdog_cycles;
      env.row.wdog = env.wdog_cycles;
      env.expect_reg(REG_WDOG_CYCLES, env.wdog_cycles, '1,
                     "WDOG_CYCLES written in the first cycle");
      env.setup_ring(3);
      foreach (earlier[j]) env.submit(rerun(earlier[j]));
      env.doorbell();
    end
    env.wait_done();
    env.final_checks();
  endtask
endclass

// Reset alone while dense vectors or projection weights are read or the tile runs its passes,
// then interaction jobs rung in the first cycle after it
class vd_test_reset_tile extends vd_test_inter;
  string point;

  function new(vd_env env, string point);
    super.new(env, "gram");
    this.point = point;
  endfunction

  virtual function void configure();
    super.configure();
    env.knobs.samples_min = 8;
    env.knobs.samples_max = 12;
    env.knobs.features_min = 4;
    env.knobs.features_max = 12;
    env.knobs.beats_min = 2;
    env.knobs.beats_max = 6;
    env.knobs.cache_mask_pct = 100;
    env.row.lat_min = 100;
    env.row.lat_max = 300;
    gen.project_pct = 100;
    gen.cols_min = 16;
    gen.cols_max = 48;
  endfunction

  // Beats delivered so far on one stream of the 256-bit port
  function longint stream_beats(int stream);
    longint total;
    total = 0;
    foreach (env.mem.read_count[key]) if (key % 16 == stream) total += env.mem.read_count[key];
    return total;
  endfunction

  virtual task body();
    vd_lite_txn bell;
    vd_lite_txn read_txn;
    longint unsigned base;
    longint start;
    int stream;

    // INTERACTION TRAFFIC UP TO THE RESET POINT
    env.setup_ring(3);
    for (int j = 0; j < 3; j++) submit(make_job(1, j));
    env.doorbell();
    stream = point == "weights" ? STREAM_PROJ : STREAM_DENSE;
    start  = env.cycle;
    while (stream_beats(stream) == 0 && env.cycle - start < 200_000) @(posedge env.vif.clk);
    vd_log::check(stream_beats(stream) != 0, $sformatf("no %s beat before the reset", point));
    if (point == "pass") env.wait_cycles($urandom_range(400, 100));
    vd_log::check(env.sb.finished_count() == 0, "a job finished before the reset");
    vd_log::info($sformatf(
                 "reset at cycle %0d after %0d dense and %0d weight beats",
                 env.cycle,
                 stream_beats(
                     STREAM_DENSE
                 ),
                 stream_beats(
                     STREAM_PROJ
                 )
                 ));

    // RESET, THEN A DOORBELL IN ITS FIRST CYCLE
    env.reset_left = 6;
    @(posedge env.vif.clk);
    read_txn = env.lite.post(0, REG_CNT_SAMPLES, 0, 0, 1);
    bell = env.lite.post(1, REG_DOORBELL, 2, 4'hF, 1);
    env.sb.new_epoch();
    env.producer = 0;
    env.enable_expected = 0;
    env.int_enable = 0;
    env.coal_timer = 0;
    env.wdog_cycles = 100_000;
    env.row.wdog = 100_000;
    env.row.lat_min = 20;
    env.row.lat_max = 120;
    base = env.alloc.take(128 << 2, 128, 4096);
    env.ring_base = base;
    env.ring_log2 = 2;
    env.sb.ring_base = base;
    env.sb.ring_log2 = 2;
    void'(env.lite.post(1, REG_RING_BASE_LO, base[31:0], 4'hF, 0));
    void'(env.lite.post(1, REG_RING_BASE_HI, base[63:32], 4'hF, 0));
    void'(env.lite.post(1, REG_RING_LOG2, 2, 4'hF, 0));
    void'(env.lite.post(1, REG_CONTROL, 1 << CONTROL_ENABLE, 4'hF, 0));
    for (int j = 0; j < 2; j++) submit(make_job(j, j + 1));
    env.sb.visible = 2;
    while (env.reset_left > 0) @(posedge env.vif.clk);
    env.cycle_counter_clear = env.cycle;
    env.enable_expected = 1;
    while (!bell.done || !read_txn.done) @(posedge env.vif.clk);
    vd_log::check_eq("CNT_SAMPLES read in the first cycle after reset", read_txn.rdata, 0);
    env.check_first_accept(bell, "doorbell");
    env.check_first_accept(read_txn, "CNT_SAMPLES read");
    env.wait_done(300_000);
    check_all();
  endtask
endclass

// Interaction jobs with write responses held for long stretches, so that the writer's B-response
// queue of every held write ID fills
class vd_test_b_hold extends vd_test_inter;
  function new(vd_env env);
    super.new(env, "gram");
  endfunction

  virtual function void configure();
    super.configure();
    env.knobs.samples_min = 14;
    env.knobs.samples_max = 16;
    env.knobs.features_min = 6;
    env.knobs.features_max = 8;
    env.knobs.len_max = 4;

    // Embedding bursts come first in the writer's queue, so holding them too would stop the rest
    env.mem.b_hold_cycles = 30_000;
    env.mem.b_hold_period = 36_000;
    env.mem.b_hold_mask = 1 << WRITE_STATUS | 1 << WRITE_INTER;
    env.max_cycles = 1_000_000;
  endfunction

  virtual task body();
    int count;
    count = env.arg("JOBS", 5);
    env.setup_ring(3);
    for (int j = 0; j < count; j++) begin
      vd_job job;
      job = make_job(0, j);
      submit(job);
      env.doorbell();
    end
    env.wait_done();
    check_all();

    // The writer keeps 16 bursts of each write ID and two records waiting for B
    for (int id = WRITE_EMBEDDING; id <= WRITE_INTER; id++) begin
      int depth;
      depth = (id == WRITE_RECORD) ? 2 : 16;
      vd_log::info($sformatf(
                   "write ID %0d: %0d bursts waited for B at most", id, env.mem.b_open_max[id]));
      if (env.mem.b_hold_mask[id]) begin
        vd_log::check(env.mem.b_open_max[id] >= depth, $sformatf(
                      "write ID %0d held but only %0d bursts waited for B, not %0d",
                      id,
                      env.mem.b_open_max[id],
                      depth
                      ));
      end
    end
  endtask
endclass

function vd_test make_gaps_test(string name, vd_env env);
  vd_test_jobs sweep;
  vd_test_bandwidth_corner bandwidth_corner;
  vd_test_ring_wrap ring_wrap;
  vd_test_clear_live clear_live;
  vd_test_disable_live disable_live;
  vd_test_big_job big_job;
  vd_test_read_once read_once;
  vd_test_merge_realloc merge_realloc;
  vd_test_reset_units reset_units;
  vd_test_reset_tile reset_tile;
  vd_test_b_hold b_hold;
  string mix;
  case (name)
    "sweep": begin
      if (!$value$plusargs("MIX=%s", mix)) mix = "random";
      sweep = new(env, mix);
      return sweep;
    end
    "bandwidth_corner": begin
      bandwidth_corner = new(env);
      return bandwidth_corner;
    end
    "ring_wrap": begin
      ring_wrap = new(env);
      return ring_wrap;
    end
    "clear_live": begin
      clear_live = new(env);
      return clear_live;
    end
    "disable_live": begin
      disable_live = new(env);
      return disable_live;
    end
    "big_job": begin
      big_job = new(env);
      return big_job;
    end
    "read_once": begin
      read_once = new(env);
      return read_once;
    end
    "merge_realloc": begin
      merge_realloc = new(env);
      return merge_realloc;
    end
    "reset_tile_weights", "reset_tile_dense", "reset_tile_pass": begin
      reset_tile = new(env, name.substr(11, name.len() - 1));
      return reset_tile;
    end
    "reset_units": begin
      reset_units = new(env);
      return reset_units;
    end
    "b_hold": begin
      b_hold = new(env);
      return b_hold;
    end
    default: return null;
  endcase
endfunction
