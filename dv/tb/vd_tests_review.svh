// Two jobs back to back on the same table numbers and rows at other bases, so a line of the
// first job made valid after the second job's invalidation would hit with the first job's bytes
class vd_test_review_epoch_race extends vd_cache_test;
  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.row.lat_min = env.arg("LAT_MIN", 16);
    env.row.lat_max = env.arg("LAT_MAX", 48);
    env.max_cycles  = 2_000_000;
  endfunction

  virtual task body();
    vd_table tables[$];
    vd_table moved[$];
    longint unsigned ids[$][$];
    int rounds;
    env.setup_ring(4);
    baseline = new();

    // t0 R=2 all ways, t1 R=2 hashed ways 0-1, t2 R=1 ways 2-3
    tables.push_back(new_table(2, 4'hF));
    tables.push_back(new_table(2, 4'h3, 1));
    tables.push_back(new_table(1, 4'hC));
    foreach (tables[t]) begin
      longint unsigned list[$];
      fresh_ids(tables[t], 96, list);
      ids.push_back(list);
    end

    // Each pair runs with both jobs in flight, the second refused for its bases
    rounds = env.arg("ROUNDS", 4);
    for (int round = 0; round < rounds; round++) begin
      clone_set(tables, moved);
      foreach (moved[t]) moved[t].base += 64 * longint'($urandom_range(4000, 1000));
      env.submit(directed_job(tables, ids, 4, round % 2));
      env.submit(directed_job(moved, ids, 4, 1));
      env.doorbell();
      env.wait_done();
      env.check_jobs();
      account_jobs();
      tables = moved;
    end
    env.final_checks();
    check_cache_totals();
  endtask
endclass

// An abort while the row port holds ARREADY low, so row reads wait in the port's address slice
class vd_test_review_abort_slice extends vd_test;
  localparam int ABORT_ROW_AR_MAX = 5;  // specification, Abort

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
    env.knobs.oor_pct = 0;
    env.knobs.hashed_pct = 100;
    env.row.lat_min = 300;
    env.row.lat_max = 400;
    env.max_cycles = 400_000;
  endfunction

  virtual task body();
    longint accepted_at_done;
    longint abort_cycle;
    longint ar_at[longint];
    env.setup_ring(3);
    for (int j = 0; j < 3; j++) env.submit(env.make_job());
    env.doorbell();
    wait_outstanding(env.num_reads / 2, 20_000);

    // Nearly every AR now waits, so the slice holds reads when the abort starts
    env.row.ar_stall_pct = env.arg("HOLD_PCT", 97);
    env.wait_cycles(40);
    fork
      abort_and_wait();
      while (env.sb.abort_done_at < 0) begin
        ar_at[env.cycle] = env.row.ar_count;
        @(posedge env.vif.clk);
      end
    join
    accepted_at_done = env.row.ar_count;
    abort_cycle = env.sb.abort_lo + 2;
    if (ar_at.exists(abort_cycle)) begin
      vd_log::info($sformatf(
                   "%0d row ARs accepted after the abort write's cycle %0d, before ABORT_DONE",
                   accepted_at_done - ar_at[abort_cycle],
                   abort_cycle
                   ));
    end else vd_log::error($sformatf("no row AR count sampled at cycle %0d", abort_cycle));

    // The abort takes effect in the cycle after the write's handshake. From then on only the
    // slice's two ARs, a split read's second half and the miss tracker's read, which may split,
    // may be accepted.
    if (env.arg("SLICE_BOUND", 0) != 0) begin
      if (ar_at.exists(abort_cycle + 1)) begin
        vd_log::check(accepted_at_done - ar_at[abort_cycle+1] <= ABORT_ROW_AR_MAX, $sformatf(
                      "%0d row ARs accepted after the abort took effect at cycle %0d, above %0d",
                      accepted_at_done - ar_at[abort_cycle+1],
                      abort_cycle + 1,
                      ABORT_ROW_AR_MAX
                      ));
      end else vd_log::error($sformatf("no row AR count sampled at cycle %0d", abort_cycle + 1));
    end

    // Idle means no row read waits at the port either
    env.row.ar_stall_pct = 0;
    for (int i = 0; i < 3000; i++) begin
      @(posedge env.vif.clk);
      vd_log::check(!env.row.previous.arvalid, $sformatf(
                    "row ARVALID high %0d cycles after ABORT_DONE with ENABLE clear", i));
      if (env.row.previous.arvalid) break;
    end
    vd_log::check_eq("row ARs accepted after ABORT_DONE", env.row.ar_count - accepted_at_done, 0);
    vd_log::check_eq("row reads outstanding after ABORT_DONE", env.row.outstanding, 0);

    // A fresh job after the abort must see none of the old reads
    env.row.lat_min = 20;
    env.row.lat_max = 80;
    enable();
    env.submit(env.make_job());
    env.doorbell();
    env.wait_done();
    env.final_checks();
  endtask
endclass

// The tile budget on a one-pass sample, with dense vectors that arrive later than the pass ends
class vd_test_review_tile_dense extends vd_test_inter_budget;
  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    env.knobs.samples_min = env.arg("SAMPLES", 24);
    env.knobs.samples_max = env.arg("SAMPLES", 24);
    env.knobs.features_min = 1;
    env.knobs.features_max = 1;
    env.knobs.tables_min = 1;
    env.knobs.tables_max = 1;
    env.knobs.beats_min = 1;
    env.knobs.beats_max = 1;
    env.mem.r_lat_min = env.arg("MEM_LAT", 480) - 16;
    env.mem.r_lat_max = env.arg("MEM_LAT", 480);
    env.max_cycles = 400_000;
  endfunction
endclass

// ERR_INTER_SAT polled back to back while it passes 0xFFFF, where its upper half takes the carry
class vd_test_review_inter_sat extends vd_test_inter;
  function new(vd_env env);
    super.new(env, "sat");
  endfunction

  virtual function void configure();
    super.configure();
    env.knobs.samples_min = env.arg("SAMPLES", 150);
    env.knobs.samples_max = env.arg("SAMPLES", 150);
    env.knobs.features_min = 31;
    env.knobs.features_max = 31;
    env.knobs.tables_min = 4;
    env.knobs.tables_max = 4;
    env.knobs.beats_min = 1;
    env.knobs.beats_max = 1;
    env.knobs.len_min = 1;
    env.knobs.len_max = 1;
    env.knobs.empty_pct = 0;
    env.knobs.oor_pct = 0;
    env.row.lat_min = 20;
    env.row.lat_max = 60;
    gen.project_pct = 0;
    gen.diag = 1;
    gen.int32 = 0;
    gen.wide_scale_pct = 0;
    env.max_cycles = 600_000;
  endfunction

  virtual task body();
    vd_job job;
    bit done;
    bit [31:0] value;
    bit [31:0] previous;
    longint reads;
    env.setup_ring(3);

    // Embeddings equal to their rows and the largest scale saturate nearly every triangle value
    job = make_job(0);
    job.inter_mult = 32'h7FFF_FFFF;
    job.inter_shift = 0;
    foreach (job.tbl[t]) begin
      job.tbl[t].mult  = 32'h7FFF_FFFF;
      job.tbl[t].shift = 0;
    end
    submit(job);
    env.doorbell();

    // Every read must see a value at or above the one before
    done = 0;
    previous = 0;
    reads = 0;
    fork
      begin
        env.wait_done();
        done = 1;
      end
      begin
        while (!done) begin
          env.read_reg(REG_ERR_INTER_SAT, value, 1);
          reads++;
          vd_log::check(
              value >= previous, $sformatf(
              "ERR_INTER_SAT fell from 0x%08h to 0x%08h at cycle %0d", previous, value, env.cycle));
          previous = value;
        end
      end
    join
    check_all();
    env.read_reg(REG_ERR_INTER_SAT, value);
    vd_log::info($sformatf("ERR_INTER_SAT 0x%08h after %0d reads", value, reads));
    vd_log::check(
        env.sb.inter.saturated > 32'hFFFF, $sformatf(
        "only %0d saturated values, the counter never passed 0xFFFF", env.sb.inter.saturated));
    vd_log::check_eq("ERR_INTER_SAT", value, env.sb.inter.saturated);
  endtask
endclass

// A job that refuses the keep while the previous job's reads of its rows are still open, so its
// requests merge into reads of the older epoch. Every row it missed must still get a line.
class vd_test_review_merge_epoch extends vd_cache_test;
  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.row.lat_min = env.arg("LAT_MIN", 250);
    env.row.lat_max = env.arg("LAT_MAX", 350);
    env.max_cycles  = 1_000_000;
  endfunction

  virtual task body();
    vd_table tables[$];
    longint unsigned ids[$][$];
    int in_set[int];
    int rows_per_table;
    int lookups;
    bit [31:0] merges;
    vd_cache_counts earlier;
    vd_cache_counts after;
    vd_cache_counts since;
    env.setup_ring(4);
    baseline = new();
    rows_per_table = env.arg("ROWS", 48);

    // Direct tables of two beats in every way, at most four rows a set over all tables
    for (int t = 0; t < 3; t++) tables.push_back(new_table(2, 4'hF));
    foreach (tables[t]) begin
      longint unsigned list[$];
      bit used[longint unsigned];
      while (list.size() < rows_per_table) begin
        longint unsigned row;
        int set;
        row = longint'($urandom) % tables[t].rows;
        if (used.exists(row)) continue;
        set = vd_cache_ref::set_of(geometry_kb(), 2, t, row);
        if (in_set.exists(set) && in_set[set] >= 4) continue;
        in_set[set] = in_set.exists(set) ? in_set[set] + 1 : 1;
        used[row]   = 1;
        list.push_back(row);
      end
      ids.push_back(list);
    end
    lookups = 3 * rows_per_table;

    // The second job is refused (keep clear) and follows the first at once
    env.submit(directed_job(tables, ids, 4, 0));
    env.submit(directed_job(tables, ids, 4, 0));
    env.doorbell();
    env.wait_done();
    env.check_jobs();
    account_jobs();
    env.read_reg(REG_CNT_MERGES, merges);
    vd_log::info($sformatf("row reads %0d, merged requests %0d", env.row.reads_count, merges));

    // Every row missed in the second job and no set overflowed, so a kept job hits everywhere
    read_counts(earlier);
    run_job(directed_job(tables, ids, 4, 1));
    read_counts(after);
    since = after.minus(earlier);
    vd_log::info($sformatf("kept job: %s, %0d lookups", since.text(), lookups));
    if (cache_on()) begin
      vd_log::check_eq("kept job: flushes", since.flush, 0);
      vd_log::check_eq("kept job: hits", since.hit, lookups);
      vd_log::check_eq("kept job: misses", since.miss, 0);
    end
    env.final_checks();
    check_cache_totals();
  endtask
endclass

// An abort while the 256-bit port holds ARREADY low, so stream reads wait in its address slices
class vd_test_review_abort_reads extends vd_test;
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
    env.knobs.oor_pct = 0;
    env.row.lat_min = 100;
    env.row.lat_max = 200;
    env.max_cycles = 400_000;
  endfunction

  virtual task body();
    longint bursts_at[longint];
    longint bursts_at_done;
    longint abort_cycle;
    longint after_abort;
    env.setup_ring(3);
    for (int j = 0; j < 3; j++) env.submit(env.make_job());
    env.doorbell();
    wait_outstanding(16, 20_000);

    // Nearly every stream read now waits at the port when the abort starts
    env.mem.ar_stall_pct = env.arg("HOLD_PCT", 97);
    env.wait_cycles(60);
    fork
      abort_and_wait();
      while (env.sb.abort_done_at < 0) begin
        bursts_at[env.cycle] = env.mem.read_bursts;
        @(posedge env.vif.clk);
      end
    join
    bursts_at_done = env.mem.read_bursts;
    abort_cycle = env.sb.abort_lo + 2;
    if (!bursts_at.exists(abort_cycle)) begin
      vd_log::error($sformatf("no read burst count sampled at cycle %0d", abort_cycle));
    end else begin
      after_abort = bursts_at_done - bursts_at[abort_cycle];
      vd_log::info($sformatf("%0d 256-bit read bursts accepted after the abort", after_abort));
      vd_log::check(
          after_abort <= 5, $sformatf(
          "%0d 256-bit read bursts issued after the abort, at most five allowed", after_abort));
    end

    // Nothing more is read while the engine is idle and disabled
    env.mem.ar_stall_pct = 0;
    env.wait_cycles(3000);
    vd_log::check_eq("256-bit read bursts after ABORT_DONE", env.mem.read_bursts - bursts_at_done,
                     0);

    // A fresh job after the abort
    enable();
    env.submit(env.make_job());
    env.doorbell();
    env.wait_done();
    env.final_checks();
  endtask
endclass

function vd_test make_review_test(string name, vd_env env);
  vd_test_review_epoch_race  epoch_race;
  vd_test_review_abort_slice abort_slice;
  vd_test_review_tile_dense  tile_dense;
  vd_test_review_inter_sat   inter_sat;
  vd_test_review_merge_epoch merge_epoch;
  vd_test_review_abort_reads abort_reads;
  case (name)
    "review_epoch_race": begin
      epoch_race = new(env);
      return epoch_race;
    end
    "review_abort_slice": begin
      abort_slice = new(env);
      return abort_slice;
    end
    "review_tile_dense": begin
      tile_dense = new(env);
      return tile_dense;
    end
    "review_inter_sat": begin
      inter_sat = new(env);
      return inter_sat;
    end
    "review_merge_epoch": begin
      merge_epoch = new(env);
      return merge_epoch;
    end
    "review_abort_reads": begin
      abort_reads = new(env);
      return abort_reads;
    end
    default: return null;
  endcase
endfunction
