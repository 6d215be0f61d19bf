// ROW FORMATS UNDER ERRORS, ABORT, RESET AND LOAD
class vd_test_format_err extends vd_test_format;
  localparam string PASS_TAP = "vd_pool.pass_taken";

  function new(vd_env env, string variant);
    super.new(env, variant);
  endfunction

  virtual function void configure();
    vd_knobs k = env.knobs;
    super.configure();
    k.fmt_mask = 1 << FMT_INT4 | 1 << FMT_INT8_RW | 1 << FMT_INT4_RW;
    k.header_mask = 1 << HDR_RANGE;
    case (variant)
      "format_cross4k": begin
        k.samples_min = 4;
        k.samples_max = 4;
        k.len_min = 2;
        k.oor_pct = 0;
        k.nonfinite_pm = 100;
      end
      "format_row_err": begin
        k.samples_min = 6;
        k.samples_max = 6;
        k.len_min = 2;
        k.oor_pct = 0;
        env.row.lat_min = 60;
        env.row.lat_max = 120;
      end
      "format_wdog": begin
        k.samples_min = 4;
        k.samples_max = 5;
        k.len_min = 1;
        k.len_max = 10;
        k.hot_pct = 30;
        k.hot_count = 2;
        k.nonfinite_pm = 30;
        env.wdog_target = env.arg("WDOG", 400);
        env.row.lat_min = env.wdog_target - 60;
        env.row.lat_max = env.wdog_target + 80;
        env.max_cycles = 600_000;
      end
      "format_abort": begin
        k.samples_min = 24;
        k.samples_max = 24;
        k.features_min = 4;
        k.features_max = 4;
        k.beats_max = 4;
        k.len_min = 12;
        k.len_max = 20;
        k.oor_pct = 0;
        k.hashed_pct = 100;
        k.nonfinite_pm = 10;
        env.row.lat_min = 1500;
        env.row.lat_max = 1900;
        env.max_cycles = 600_000;
      end
      "format_reset": begin
        k.samples_min = 16;
        k.samples_max = 16;
        k.features_min = 4;
        k.features_max = 4;
        k.beats_max = 4;
        k.len_min = 8;
        k.len_max = 16;
        k.nonfinite_pm = 10;
        env.row.lat_min = 600;
        env.row.lat_max = 900;
      end
      "format_int4_repeat": begin
        k.samples_min = 48;
        k.samples_max = 48;
        k.len_min = 1;
        k.len_max = 1;
        k.empty_pct = 0;
        k.hot_pct = 100;
        k.hot_count = 1;
        k.repeat_pct = 0;
        env.row.lat_min = 500;
        env.row.lat_max = 500;
        env.row.interleave_pct = 0;
      end
      "format_int4_one_row": begin
        k.samples_min = 24;
        k.samples_max = 24;
        k.features_min = 4;
        k.features_max = 4;
        k.tables_min = 4;
        k.tables_max = 4;
        k.fmt_mask = 1 << FMT_INT4 | 1 << FMT_INT4_RW;
        k.beats_max = 4;
        k.len_min = 1;
        k.len_max = 1;
        k.empty_pct = 0;
        k.hashed_pct = 100;
        k.oor_pct = 0;
        k.nonfinite_pm = 20;
        env.row.lat_min = 100;
        env.row.lat_max = 200;
        env.mem.log_writes = 1;
      end
      default: ;
    endcase
  endfunction

  // Reads of rows whose burst crosses 4 KB, by format
  function void count_split_rows(vd_job job, ref int split[4]);
    foreach (job.tbl[t]) begin
      vd_table table_desc = job.tbl[t];
      for (longint unsigned row = 0; row < table_desc.rows; row++) begin
        longint unsigned address = table_desc.row_address(row);
        if (address[11:0] + 64 * table_desc.beats <= 4096) continue;
        if (env.cov.reads_of_row.exists(address)) split[table_desc.format]++;
      end
    end
  endfunction

  // ROWS SPLIT AT 4 KB
  // Two direct tables of each format with a few rows, row 0 one to four beats below a 4 KB
  // boundary, so the first burst of a row-wise row may hold the header beat alone.
  task cross4k_body();
    vd_table tables[$];
    vd_job jobs[$];
    int split[4];
    int formats[3] = '{FMT_INT4, FMT_INT8_RW, FMT_INT4_RW};
    for (int t = 0; t < 6; t++) begin
      vd_table table_desc;
      int format = formats[t%3];
      table_desc = format_table(format, format[0] ? 2 + t % 3 : 2 + t, t % 4, 0, POLICY_ZERO);
      table_desc.rows = 3 + t % 3;
      table_desc.base = table_desc.region + 4096 * 5 - 64 * (1 + t % 4);
      tables.push_back(table_desc);
    end
    use_tables(tables, 6);
    env.setup_ring(3);
    for (int j = 0; j < 3; j++) begin
      jobs.push_back(env.make_job());
      run_one(jobs[j]);
    end
    finish_jobs();
    foreach (jobs[j]) count_split_rows(jobs[j], split);
    vd_log::info($sformatf("%0d of %0d row reads split; split rows INT4 %0d, INT8 RW %0d, INT4 RW %0d",
                           env.row.ar_count - env.row.reads_count, env.row.reads_count,
                           split[FMT_INT4], split[FMT_INT8_RW], split[FMT_INT4_RW]));
    vd_log::check(split[FMT_INT4] != 0, "no INT4 row read across 4 KB");
    vd_log::check(split[FMT_INT8_RW] != 0, "no INT8 row-wise row read across 4 KB");
    vd_log::check(split[FMT_INT4_RW] != 0, "no INT4 row-wise row read across 4 KB");
  endtask

  // ERROR RESPONSES ON ROW-WISE ROWS
  // Rows that several bags want get SLVERR or DECERR on the header beat or on a later beat, and
  // half of them also a non-finite header, which the error must hide. Four more shared rows keep
  // OKAY beats with a non-finite header, so ROW_QPARAM is seen beside ROW_ERR.
  task row_err_body();
    vd_table tables[$];
    vd_job job;
    int wanted[longint unsigned];
    longint unsigned shared[$];
    longint unsigned poisoned[$];
    bit merged_error;
    int formats[4] = '{FMT_INT8_RW, FMT_INT4_RW, FMT_INT8_RW, FMT_INT4_RW};
    int beats[4] = '{2, 2, 3, 4};
    foreach (formats[t]) begin
      tables.push_back(format_table(formats[t], beats[t], t, 0, POLICY_ZERO));
      tables[t].rows = 12;
    end
    use_tables(tables, 8);
    env.setup_ring(3);
    job = env.make_job();
    wanted_rows(job, wanted);
    foreach (wanted[address]) if (wanted[address] > 1) shared.push_back(address);
    shared.shuffle();
    vd_log::check(shared.size() >= 14, $sformatf("only %0d rows wanted by two bags", shared.size()));
    env.submit(job);

    // header beat on even rows, a later beat on odd rows
    for (int i = 0; i < shared.size() && i < 14; i++) begin
      longint unsigned address = shared[i];
      int row_beats = env.row.row_expect[address];
      if (i < 10) begin
        int beat = (i % 2 == 0) ? 0 : 1 + $urandom_range(row_beats - 2);
        env.row.poison[address+64*beat] = (i % 3 == 0) ? RESP_SLVERR : RESP_DECERR;
        poisoned.push_back(address);
      end
      if (i % 4 < 2 || i >= 10)
        vd_ref::header_pin[address] = {16'h3C00, (i % 3 == 1) ? FP16_INF : FP16_NAN};
    end
    env.doorbell();
    finish_jobs();

    foreach (poisoned[i]) begin
      int reads;
      reads = env.cov.reads_of_row.exists(poisoned[i]) ? env.cov.reads_of_row[poisoned[i]] : 0;
      vd_log::check_eq($sformatf("outcome of poisoned row 0x%0h", poisoned[i]),
                       env.row.outcome[poisoned[i]], OUTCOME_ERR);
      if (reads > 0 && reads < wanted[poisoned[i]]) merged_error = 1;
    end
    vd_log::check(merged_error, "no merged read of a row with an error response");
    vd_log::check(env.sb.cause_count[CAUSE_ROW_ERR] != 0, "no ROW_ERR bag");
    vd_log::check(env.sb.cause_count[CAUSE_ROW_QPARAM] != 0, "no ROW_QPARAM bag");
  endtask

  // WATCHDOG ON ROW-WISE READS
  // One row in eight answers at three times the watchdog, and the slow row-wise rows carry a
  // non-finite header that the expiry must hide.
  task wdog_body();
    longint unsigned rows[$];
    int pinned;
    env.setup_ring(3);
    for (int j = 0; j < 2; j++) env.submit(env.make_job());
    foreach (env.row.row_expect[address]) rows.push_back(address);
    foreach (rows[i]) begin
      if ($urandom_range(7) != 0) continue;
      env.row.slow[rows[i]] = 3 * env.wdog_target;
      if (vd_ref::header_areas.exists(rows[i] >> 42) && i % 2 == 0) begin
        vd_ref::header_pin[rows[i]] = {FP16_NAN, 16'h3C00};
        pinned++;
      end
    end
    env.doorbell();
    finish_jobs();
    env.check_merges = 0;
    vd_log::info($sformatf("%0d slow rows with a pinned NaN bias", pinned));
    vd_log::check(pinned != 0, "no slow row-wise row");
    vd_log::check(env.sb.cause_count[CAUSE_ROW_TIMEOUT] != 0, "no ROW_TIMEOUT bag");
  endtask

  // Result of a job's status record, or -1 when it has none
  function int record_result(vd_job job);
    if (!job.record_seen || job.record_err) return -1;
    return int'(env.mem.read32((job.record_addr & ~64'h1F) + 4) & 32'hFF);
  endfunction

  // ABORT WITH INT4 AND ROW-WISE READS OUTSTANDING
  task abort_body();
    vd_job next;
    int aborted;
    env.setup_ring(3);
    for (int j = 0; j < 4; j++) env.submit(env.make_job());
    env.doorbell();
    wait_outstanding(env.num_reads - 8, 20_000);
    vd_log::check(env.row.outstanding >= env.num_reads - 16, $sformatf(
                  "only %0d row reads outstanding before the abort", env.row.outstanding));
    abort_and_wait();
    foreach (env.sb.jobs[j]) aborted += record_result(env.sb.jobs[j]) == RESULT_ABORTED;
    vd_log::check(aborted != 0, "no job recorded ABORTED");

    env.row.lat_min = 20;
    env.row.lat_max = 80;
    enable();
    next = env.make_job();
    run_one(next);
    finish_jobs();
    vd_log::check(next.evaluated, "the job after the abort was not checked bag by bag");
  endtask

  // RESET IN ROW-WISE TRAFFIC
  task reset_body();
    vd_job next;
    env.setup_ring(3);
    for (int j = 0; j < 3; j++) env.submit(env.make_job());
    env.doorbell();
    wait_outstanding(env.num_reads / 2, 20_000);
    vd_log::check(env.row.outstanding > 0, "no row reads outstanding at the reset");
    env.reset_dut(6);

    env.row.lat_min = 20;
    env.row.lat_max = 100;
    env.setup_ring(3);
    next = env.make_job();
    run_one(next);
    finish_jobs();
    vd_log::check(next.evaluated, "the job after the reset was not checked bag by bag");
  endtask

  // ONE INT4 ROW THROUGH MANY BAGS
  // Every bag wants the same row of an INT4 table of R = 4, so each read collects up to
  // MAX_FANOUT bags and the walker spends two passes on each of their beats.
  task int4_repeat_body();
    vd_table tables[$];
    longint unsigned hot;
    longint reads;
    longint requests;
    tables.push_back(format_table(FMT_INT4, MAX_INT4_BEATS, MODE_SUM, 1, POLICY_ZERO));
    use_tables(tables, 2);
    env.setup_ring(3);
    run_one(env.make_job());
    finish_jobs();
    foreach (env.cov.reads_of_row[address]) hot = address;
    reads = env.cov.reads_of_row.size() == 1 ? env.cov.reads_of_row[hot] : 0;
    foreach (env.sb.jobs[j]) begin
      vd_job job = env.sb.jobs[j];
      requests += job.offsets[job.bags()] - job.offsets[0];
    end
    vd_log::info($sformatf("one row, %0d requests on %0d reads", requests, reads));
    vd_log::check(env.cov.reads_of_row.size() == 1, "the bags read more than one row");
    vd_log::check(reads != 0 && (requests + reads - 1) / reads == MAX_FANOUT, $sformatf(
                  "%0d requests on %0d reads never fill a read to MAX_FANOUT", requests, reads));
  endtask

  // BAGS OF ONE INT4 ROW
  // Each bag takes 2R pool passes and writes 4R 256-bit beats, so the pool takes a pass in at
  // most half of the cycles and the row port is busy in at most a quarter. The tap counts the
  // passes of a row with a non-finite header too, because they cross the pool flagged.
  task int4_one_row_body();
    longint passes;
    longint expected_passes;
    longint beats;
    longint expected_beats;
    longint span;
    env.setup_ring(3);
    for (int j = 0; j < 2; j++) run_one(env.make_job());
    finish_jobs();

    foreach (env.sb.jobs[j]) begin
      vd_job job = env.sb.jobs[j];
      if (!job.evaluated) continue;
      for (int k = 0; k < job.bags(); k++) begin
        int f = k % job.features;
        expected_beats += 2 * job.fmap_beats[f];
        if ((job.status_words[k][NUM_CAUSES-1:0] & ~(NUM_CAUSES'(1) << CAUSE_ROW_QPARAM)) == 0)
          expected_passes += job.fmap_beats[f];
      end
    end
    foreach (env.mem.write_log[i]) begin
      if (env.mem.write_log[i].id == WRITE_EMBEDDING) beats += env.mem.write_log[i].beats;
    end
    passes = vd_cover_hits::tally(PASS_TAP);
    span = env.row.last_beat_cycle - env.row.first_ar_cycle + 1;
    vd_log::info($sformatf("pool passes %0d, embedding beats %0d, row beats %0d in %0d cycles",
                           passes, beats, env.row.beat_count, span));
    vd_log::check_eq("embedding write beats", beats, expected_beats);
    vd_log::check_eq("pool passes", passes, expected_passes);
    vd_log::check(real'(env.row.beat_count) / span <= 0.255, $sformatf(
                  "row port busy %.4f above a quarter", real'(env.row.beat_count) / span));
    vd_log::check(real'(passes) / span <= 0.505, $sformatf(
                  "pool passes in %.4f of cycles, above one half", real'(passes) / span));
  endtask

  virtual task body();
    case (variant)
      "format_cross4k": cross4k_body();
      "format_row_err": row_err_body();
      "format_wdog": wdog_body();
      "format_abort": abort_body();
      "format_reset": reset_body();
      "format_int4_repeat": int4_repeat_body();
      "format_int4_one_row": int4_one_row_body();
      default: vd_log::error({"no format case ", variant});
    endcase
  endtask
endclass

// 1% malformed bags, 1% row errors and 1% non-finite row-wise headers over every format
class vd_test_format_error_workload extends vd_test_error_workload;
  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    env.knobs.fmt_mask = 15;
    env.knobs.header_mask = (1 << NUM_HDR_CLASSES) - 1;
    env.knobs.nonfinite_pm = 10;
    env.knobs.elems_pct = 20;
  endfunction

  virtual task body();
    super.body();
    vd_log::check(env.sb.cause_count[CAUSE_BAD_LEN] + env.sb.cause_count[CAUSE_BAD_OFFSETS] != 0,
                  "no malformed bag");
    vd_log::check(env.sb.cause_count[CAUSE_ROW_ERR] != 0, "no ROW_ERR bag");
    vd_log::check(env.sb.cause_count[CAUSE_ROW_QPARAM] != 0, "no ROW_QPARAM bag");
  endtask
endclass

// ROW-WISE BANDWIDTH
// The performance workload on 128-byte INT8 row-wise rows, or on 64-byte INT4 row-wise rows,
// where the pool's passes carry the target.
class vd_test_format_bandwidth extends vd_test_bandwidth;
  localparam string PASS_TAP = "vd_pool.pass_taken";
  int format;
  longint passes_start = -1;
  longint passes_last;
  longint beat_seen = -1;

  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    format = env.arg("FMT", FMT_INT8_RW);
    env.knobs.fmt_mask = 1 << format;
    env.knobs.beats_min = format[0] ? 1 : 2;
    env.knobs.beats_max = env.knobs.beats_min;
  endfunction

  // Pool passes at the window's first AR and at its latest row beat
  task follow_passes();
    forever begin
      @(posedge env.vif.clk);
      if (passes_start < 0 && env.row.window_start >= 0)
        passes_start = vd_cover_hits::tally(PASS_TAP);
      if (env.row.window_last != beat_seen) begin
        beat_seen   = env.row.window_last;
        passes_last = vd_cover_hits::tally(PASS_TAP);
      end
    end
  endtask

  virtual task body();
    vd_job jobs[$];
    real span;
    real busy;
    real pass_share;
    real ceiling;
    real figure;
    real target;
    int pooling;
    int latency;
    string name;
    pooling = env.knobs.len_min;
    latency = env.arg("LAT", 192);
    env.setup_ring(3);
    for (int j = 0; j < 5; j++) begin
      jobs.push_back(env.make_job());
      env.submit(jobs[j]);
    end
    env.row.measure_lo = jobs[1].tbl[0].region;
    env.row.measure_hi = jobs[4].tbl[25].region + (64'd1 << 42);
    fork
      follow_passes();
    join_none
    env.doorbell();
    env.wait_done();

    span = real'(env.row.window_last - env.row.window_start + 1);
    busy = real'(env.row.window_beats) / span;
    pass_share = real'(passes_last - passes_start) / span;
    name = $sformatf("p%0d_l%0d", pooling, latency);
    $display("MEASURE row_busy_rw%0d_%s %.4f", format[0] ? 4 : 8, name, busy);
    $display("MEASURE pool_pass_rw%0d_%s %.4f", format[0] ? 4 : 8, name, pass_share);

    // Port bounds, with the same small allowance for the readout after the window
    ceiling = real'(pooling) / real'(pooling + 1);
    vd_log::check(pass_share <= ceiling + 0.005, $sformatf(
                  "pool passes in %.4f of cycles, above the port bound %.4f", pass_share, ceiling));
    if (format[0]) ceiling = ceiling / 2.0;
    vd_log::check(busy <= ceiling + 0.005, $sformatf(
                  "row port busy %.4f above the port bound %.4f", busy, ceiling));

    // INT4 rows are measured on the pool, the others on the row port
    figure = format[0] ? pass_share : busy;
    target = latency >= 400 ? 0.80 : 0.88;
    if (env.num_reads == 256 && env.num_slots == 64) begin
      vd_log::check(figure >= target, $sformatf(
                    "%s %s %.4f below the target %.2f", format[0] ? "pool passes" : "row port busy",
                    name, figure, target));
    end else vd_log::check(figure > 0.0, $sformatf("%s: nothing measured in the window", name));
    env.final_checks();
  endtask
endclass

function vd_test make_format_err_test(string name, vd_env env);
  vd_test_format_err format_err;
  vd_test_format_error_workload workload;
  vd_test_format_bandwidth bandwidth;
  case (name)
    "format_error_workload": begin
      workload = new(env);
      return workload;
    end
    "format_bandwidth": begin
      bandwidth = new(env);
      return bandwidth;
    end
    default: begin
      format_err = new(env, name);
      return format_err;
    end
  endcase
endfunction
