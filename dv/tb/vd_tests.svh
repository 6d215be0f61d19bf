// TESTS
virtual class vd_test;
  vd_env env;

  function new(vd_env env);
    this.env = env;
  endfunction

  // Knobs of the test, before the plusargs of its list line
  virtual function void configure();
  endfunction

  pure virtual task body();

  // +PRELOAD_COUNTERS runs a case on counters preloaded to 2^32 - 1, and +WRAP names the
  // counters that must pass 2^32 in it
  task run();
    string wrap;
    configure();
    env.apply_plusargs();
    env.reset_dut();
    if (env.arg("PRELOAD_COUNTERS", 0) != 0) env.preload_counters(32'hFFFF_FFFF);
    body();
    if ($value$plusargs("WRAP=%s", wrap)) env.expect_wrapped_list(wrap);
    env.finish();
  endtask

  task run_and_check(int jobs, int log2 = 4);
    env.setup_ring(log2);
    env.run_jobs(jobs);
    env.wait_done();
    env.final_checks();
  endtask

  // Abort while the engine works; returns once ABORT_DONE is seen
  task abort_and_wait(int limit = 200_000);
    vd_lite_txn txn;
    bit [31:0] value;
    longint start;
    longint last_response;
    env.write_reg(REG_INT_ENABLE, env.int_enable | (1 << INT_ABORT_DONE));
    env.irq_rise_cycle = -1;
    txn = env.lite.post(1, REG_CONTROL, (1 << CONTROL_ABORT) | (1 << CONTROL_ENABLE), 4'hF, 1);
    while (txn.accept_cycle < 0) @(posedge env.vif.clk);
    env.sb.note_abort();
    env.cov.on_abort(env.reads_outstanding(), txn.accept_cycle);
    env.row.abort_cycle = txn.accept_cycle;
    env.row.ars_after_abort = 0;
    env.row1.abort_cycle = txn.accept_cycle;
    env.row1.ars_after_abort = 0;
    env.sb.abort_lo = txn.accept_cycle - 2;
    env.sb.reads_in_abort = 0;
    env.sb.abort_hi = 64'h7FFF_FFFF_FFFF_FFFF;
    env.sb.abort_done_at = -1;
    while (!txn.done) @(posedge env.vif.clk);
    env.sb.abort_hi = txn.done_cycle + 2;
    start = env.cycle;
    vd_log::info($sformatf(
                 "abort accepted at cycle %0d with %0d row reads outstanding",
                 txn.accept_cycle,
                 env.reads_outstanding()
                 ));
    while (env.irq_rise_cycle < 0 && env.cycle - start < limit) @(posedge env.vif.clk);
    vd_log::check(env.irq_rise_cycle >= 0, "abort never completed (no ABORT_DONE interrupt)");
    env.sb.abort_done_at = env.irq_rise_cycle;
    env.cov.on_abort_done();

    // The bound runs from the last row or 256-bit response, once the write port is open again
    last_response = txn.accept_cycle;
    if (env.last_row_beat() > last_response) last_response = env.last_row_beat();
    if (env.mem.last_r_cycle > last_response) last_response = env.mem.last_r_cycle;
    if (env.mem.aw_hold_until > last_response) last_response = env.mem.aw_hold_until;
    if (env.mem.w_hold_until > last_response) last_response = env.mem.w_hold_until;
    if (env.mem.b_hold_period == 0 && env.mem.b_hold_cycles > last_response)
      last_response = env.mem.b_hold_cycles;
    vd_log::info($sformatf("MEASURE abort_to_idle %0d", env.irq_rise_cycle - last_response));
    vd_log::info($sformatf("row ARs after the abort: %0d on port 0, %0d on port 1",
                           env.row.ars_after_abort, env.row1.ars_after_abort));
    vd_log::check(
        env.irq_rise_cycle - last_response <= 2000 + 4, $sformatf(
        "abort done %0d cycles after the last response", env.irq_rise_cycle - last_response));
    vd_log::check(env.reads_outstanding() == 0, "row reads still outstanding after ABORT_DONE");
    vd_log::check(env.mem.writes.size() == 0 && env.mem.bresps.size() == 0,
                  "256-bit writes still outstanding after ABORT_DONE");
    env.read_reg(REG_STATUS, value);
    vd_log::check_eq("STATUS.ABORTING after ABORT_DONE", value[STATUS_ABORTING], 0);
    vd_log::check_eq("STATUS.ENABLED after ABORT_DONE", value[STATUS_ENABLED], 0);
    vd_log::check_eq("STATUS.IDLE after ABORT_DONE", value[STATUS_IDLE], 1);
    env.enable_expected = 0;
    env.abort_done_expected = 1;
    env.sb.items_exact = 0;
  endtask

  task enable();
    env.write_reg(REG_CONTROL, 1 << CONTROL_ENABLE);
    env.enable_expected = 1;
  endtask

  task wait_outstanding(int target, int limit = 100_000);
    longint start;
    start = env.cycle;
    while (env.reads_outstanding() < target && env.cycle - start < limit) @(posedge env.vif.clk);
  endtask
endclass

// One small job of sum pooling on direct tables
class vd_test_smoke extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.knobs.modes_mask = 1 << MODE_SUM;
    env.knobs.hashed_pct = 0;
    env.knobs.oor_pct = 0;
    env.knobs.samples_max = 2;
    env.knobs.features_max = 2;
    env.knobs.tables_max = 2;
    env.knobs.len_max = 6;
    env.knobs.beats_max = 2;
  endfunction
  virtual task body();
    run_and_check(env.arg("JOBS", 1));
  endtask
endclass

// Constrained random jobs with a named mix of knobs
class vd_test_jobs extends vd_test;
  string mix;
  function new(vd_env env, string mix);
    super.new(env);
    this.mix = mix;
  endfunction
  virtual function void configure();
    vd_knobs k = env.knobs;
    case (mix)
      "modes": begin
        k.hashed_pct = 50;
        k.oor_pct = 25;
        k.samples_max = 4;
        k.features_max = 6;
      end
      "policies": begin
        k.hashed_pct = 0;
        k.rows_mask = 1 << 0;
        k.oor_pct = 40;
        k.repeat_pct = 20;
      end
      "hash": begin
        k.hashed_pct = 100;
        k.rows_mask  = 5'b01111;
      end
      "mixed_rows": begin
        k.features_min = 4;
        k.features_max = 10;
        k.tables_min   = 4;
        k.tables_max   = 8;
        k.samples_max  = 3;
      end
      "repeat_ids": begin
        k.samples_min = 16;
        k.samples_max = 20;
        k.features_min = 4;
        k.features_max = 4;
        k.hot_pct = 60;
        k.hot_count = 1;
        k.repeat_pct = 30;
        k.len_min = 4;
        k.len_max = 40;
        k.oor_pct = 0;
      end
      "bag_extremes": begin
        k.samples_max = 3;
        k.features_max = 3;
        k.empty_pct = 25;
        k.long_pct = 20;
        k.len_max = 64;
        env.max_cycles = 1_500_000;
      end
      "bad_tables": begin
        k.features_min = 4;
        k.features_max = 10;
        k.bad_table_pct = 30;
        k.bad_table_num_pct = 15;
        k.size_mismatch_pct = 15;
      end
      "malformed": begin
        k.samples_max  = 6;
        k.malformed_pm = 150;
      end
      "backpressure": begin
        env.row.ar_stall_pct = 40;
        env.row.r_stall_pct = 40;
        env.row.interleave_pct = 80;
        env.mem.ar_stall_pct = 40;
        env.mem.aw_stall_pct = 50;
        env.mem.w_stall_pct = 50;
        env.mem.r_gap_pct = 30;
        env.mem.r_interleave_pct = 50;
        env.lite.delay_max = 8;
      end
      "random": begin
        k.malformed_pm = 20;
        k.bad_table_pct = 5;
        k.bad_table_num_pct = 3;
        k.size_mismatch_pct = 3;
        k.long_pct = 1;
        k.hot_pct = 10;
        env.row.lat_min = 10;
        env.row.lat_max = 300;
        env.row.ar_stall_pct = 10;
        env.row.r_stall_pct = 10;
        env.row.err_ppm = 3000;
        env.mem.aw_stall_pct = 20;
        env.mem.w_stall_pct = 20;
        env.mem.r_gap_pct = 10;
        env.mem.r_err_ppm = 3000;
        env.max_cycles = 1_000_000;
      end
      default: ;
    endcase
  endfunction
  virtual task body();
    if (env.mem.r_err_ppm != 0) env.sb.items_exact = 0;
    env.setup_ring(env.arg("RING_LOG2", 3));
    env.run_jobs(env.arg("JOBS", 4));
    env.wait_done();
    if (env.mem.r_err_ppm != 0) env.sb.items_exact = 0;
    env.final_checks();
  endtask
endclass

// Rows that cross a 4 KB boundary
class vd_test_cross4k extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.knobs.beats_min = 2;
    env.knobs.hashed_pct = 0;
    env.knobs.rows_mask = 1 << 0;
    env.knobs.oor_pct = 0;
  endfunction
  virtual task body();
    vd_job  job;
    longint splits;
    env.setup_ring(3);
    for (int j = 0; j < 3; j++) begin
      job = env.make_job();

      // Put row 0 of every table just below a 4 KB boundary
      foreach (job.tbl[t]) job.tbl[t].base = job.tbl[t].region + 4096 * 5 - 64 * (1 + t % 7);
      env.submit(job);
      env.doorbell();
    end
    env.wait_done();
    splits = env.row.ar_count - env.row.reads_count;
    vd_log::info($sformatf("%0d of %0d row reads were split at 4 KB", splits, env.row.reads_count));
    vd_log::check(splits > 0, "no row read crossed 4 KB");
    env.final_checks();
  endtask
endclass

// Two jobs back to back on different table sets, the second starting while the first drains
class vd_test_two_jobs extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.knobs.samples_min = 6;
    env.knobs.samples_max = 8;
    env.knobs.features_min = 4;
    env.knobs.features_max = 6;
    env.knobs.len_min = 8;
    env.knobs.len_max = 24;
    env.row.lat_min = 150;
    env.row.lat_max = 250;
  endfunction
  virtual task body();
    env.setup_ring(3);
    env.submit(env.make_job());
    env.submit(env.make_job());
    env.doorbell();
    env.wait_done();
    vd_log::check(env.sb.jobs[1].desc_ar_cycle < env.sb.jobs[0].record_aw_cycle, $sformatf(
                  "second descriptor fetched at %0d, after the first record at %0d",
                  env.sb.jobs[1].desc_ar_cycle,
                  env.sb.jobs[0].record_aw_cycle
                  ));
    env.final_checks();
  endtask
endclass

// Poisoned rows shared by many bags
class vd_test_poison extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.knobs.samples_min = 8;
    env.knobs.samples_max = 12;
    env.knobs.hot_pct = 20;
    env.knobs.hot_count = 2;
    env.knobs.len_min = 2;
    env.knobs.len_max = 16;
    env.row.lat_min = 40;
    env.row.lat_max = 200;
  endfunction
  virtual task body();
    longint unsigned rows[$];
    env.setup_ring(3);
    for (int j = 0; j < 3; j++) begin
      vd_job job;
      job = env.make_job();
      env.submit(job);
    end

    // every beat of about one row in twenty fails, the hot rows among them
    foreach (env.row.row_expect[address]) rows.push_back(address);
    foreach (rows[i]) begin
      if ($urandom_range(19) == 0 || i < 3) begin
        for (int b = 0; b < env.row.row_expect[rows[i]]; b++) begin
          env.row.poison[rows[i]+64*b] = (b % 2) ? RESP_DECERR : RESP_SLVERR;
        end
      end
    end
    env.doorbell();
    env.wait_done();
    env.final_checks();
  endtask
endclass

// Abort with every row read outstanding and late returns, then more jobs
class vd_test_abort extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.knobs.samples_min = 24;
    env.knobs.samples_max = 24;
    env.knobs.features_min = 4;
    env.knobs.features_max = 4;
    env.knobs.len_min = 12;
    env.knobs.len_max = 20;
    env.knobs.oor_pct = 0;
    env.knobs.hashed_pct = 100;
    env.row.lat_min = 1500;
    env.row.lat_max = 1900;
    env.max_cycles = 600_000;
  endfunction
  virtual task body();
    env.setup_ring(3);
    for (int j = 0; j < 4; j++) env.submit(env.make_job());
    env.doorbell();
    wait_outstanding(env.num_reads - 8, 20_000);
    vd_log::check(env.row.outstanding >= env.num_reads - 16, $sformatf(
                  "only %0d row reads outstanding before the abort", env.row.outstanding));
    abort_and_wait();
    env.row.lat_min = 20;
    env.row.lat_max = 80;
    enable();
    env.submit(env.make_job());
    env.doorbell();
    env.wait_done();
    env.final_checks();
  endtask
endclass

// An ID beat and a weight beat answered with errors inside 1,024-row bags
class vd_test_fetch_err_long extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.knobs.samples_min = 2;
    env.knobs.samples_max = 2;
    env.knobs.features_min = 2;
    env.knobs.features_max = 2;
    env.knobs.long_pct = 100;
    env.knobs.empty_pct = 0;
    env.knobs.modes_mask = 1 << MODE_WEIGHTED;
    env.knobs.oor_pct = 0;
    env.max_cycles = 1_000_000;
  endfunction
  virtual task body();
    vd_job job;
    longint unsigned address;
    env.setup_ring(3);
    job = env.make_job();
    address = job.ids_addr + 8 * (job.offsets[1] + 517);
    env.mem.add_error_range(address & ~64'h1F, (address & ~64'h1F) + 32, 1, 0);
    address = job.weights_addr + job.offsets[2] + 901;
    env.mem.add_error_range(address & ~64'h1F, (address & ~64'h1F) + 32, 1, 0, RESP_DECERR);
    env.submit(job);
    env.doorbell();
    env.wait_done();
    env.sb.items_exact = 0;
    env.final_checks();
  endtask
endclass

// Consecutive bags ask for one row while its first beat returns, with expiry and abort variants
class vd_test_merge extends vd_test;
  string variant;
  function new(vd_env env, string variant);
    super.new(env);
    this.variant = variant;
  endfunction
  virtual function void configure();
    int latency;
    latency = env.arg("LAT", 12);
    env.knobs.samples_min = 40;
    env.knobs.samples_max = 40;
    env.knobs.features_min = 2;
    env.knobs.features_max = 2;
    env.knobs.tables_min = 1;
    env.knobs.tables_max = 1;
    env.knobs.len_min = 1;
    env.knobs.len_max = 3;
    env.knobs.empty_pct = 0;
    env.knobs.hot_pct = 90;
    env.knobs.hot_count = 1;
    env.knobs.oor_pct = 0;
    env.row.lat_min = latency;
    env.row.lat_max = latency;
    env.row.interleave_pct = 0;
    if (variant == "expiry") env.wdog_target = env.arg("WDOG", latency);
  endfunction
  virtual task body();
    env.setup_ring(3);
    for (int j = 0; j < 3; j++) env.submit(env.make_job());
    env.doorbell();
    if (variant == "abort") begin
      wait_outstanding(1);
      env.wait_cycles(env.row.lat_min);
      abort_and_wait();
      enable();
    end
    env.wait_done();
    if (variant == "expiry") env.check_merges = 0;
    env.final_checks();
  endtask
endclass

// Watchdog set near the memory latency, plus rows that never answer in time
class vd_test_wdog extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.wdog_target = env.arg("WDOG", 400);
    env.row.lat_min = env.wdog_target - 60;
    env.row.lat_max = env.wdog_target + 80;
    env.knobs.samples_min = 4;
    env.knobs.samples_max = 6;
    env.knobs.hot_pct = 10;
    env.max_cycles = 800_000;
  endfunction
  virtual task body();
    longint unsigned rows[$];
    env.setup_ring(3);
    for (int j = 0; j < 3; j++) env.submit(env.make_job());
    foreach (env.row.row_expect[address]) rows.push_back(address);
    foreach (rows[i]) if ($urandom_range(15) == 0) env.row.slow[rows[i]] = 3 * env.wdog_target;
    env.doorbell();
    env.wait_done();
    env.check_merges = 0;
    env.final_checks();
  endtask
endclass

// Abort while write bursts are held by AW and W backpressure
class vd_test_abort_write extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.knobs.samples_min = 12;
    env.knobs.samples_max = 16;
    env.knobs.beats_min = 4;
    env.knobs.len_max = 4;
    env.mem.aw_stall_pct = 85;
    env.mem.w_stall_pct = 85;
    env.max_cycles = 600_000;
  endfunction
  virtual task body();
    longint start;
    env.setup_ring(3);
    for (int j = 0; j < 3; j++) env.submit(env.make_job());
    env.doorbell();
    start = env.cycle;

    // wait for a burst whose AW is in and whose data is not
    while (!(env.mem.writes.size() != 0 && env.mem.writes[0].beats > 1) && env.cycle - start < 100_000) begin
      @(posedge env.vif.clk);
    end
    vd_log::check(env.mem.writes.size() != 0, "no write burst in progress before the abort");
    abort_and_wait();
    env.mem.aw_stall_pct = 10;
    env.mem.w_stall_pct  = 10;
    enable();
    env.submit(env.make_job());
    env.doorbell();
    env.wait_done();
    env.final_checks();
  endtask
endclass

// Reset with row reads outstanding, register access in the first cycle, then new jobs
class vd_test_reset_traffic extends vd_test;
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
    env.row.lat_min = 600;
    env.row.lat_max = 900;
  endfunction
  virtual task body();
    vd_lite_txn read_txn;
    vd_lite_txn write_txn;
    env.setup_ring(3);
    for (int j = 0; j < 3; j++) env.submit(env.make_job());
    env.doorbell();
    wait_outstanding(env.num_reads / 2, 20_000);
    vd_log::check(env.row.outstanding > 0, "no row reads outstanding at the reset");

    // reset now, with a read and a write waiting for the first cycle after it
    env.reset_left = 6;
    @(posedge env.vif.clk);
    read_txn  = env.lite.post(0, REG_ID, 0, 0, 1);
    write_txn = env.lite.post(1, REG_COAL_TIMER, 32'h1234_5678, 4'hF, 1);
    env.sb.new_epoch();
    env.producer = 0;
    env.enable_expected = 0;
    env.wdog_cycles = 100_000;
    env.row.wdog = 100_000;
    env.int_enable = 0;
    env.coal_timer = 0;
    while (env.reset_left > 0) @(posedge env.vif.clk);
    env.cycle_counter_clear = env.cycle;
    while (!read_txn.done || !write_txn.done) @(posedge env.vif.clk);
    vd_log::check_eq("ID read in the first cycle after reset", read_txn.rdata, ID_VALUE);
    env.check_first_accept(read_txn, "ID read");
    env.check_first_accept(write_txn, "COAL_TIMER write");
    env.expect_reg(REG_COAL_TIMER, 32'h1234_5678, '1, "COAL_TIMER written in the first cycle");
    env.expect_reg(REG_CONSUMER, 0, '1, "CONSUMER after reset");
    env.row.lat_min = 20;
    env.row.lat_max = 100;
    run_and_check(2, 3);
  endtask
endclass

// Doorbell in the first cycle after reset, with the job starting after the sweep and ENABLE
class vd_test_doorbell_first extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual task body();
    vd_job job;
    vd_lite_txn bell;
    vd_lite_txn enable_txn;
    longint unsigned base;
    env.reset_left = 6;
    @(posedge env.vif.clk);
    base = env.alloc.take(128 << 2, 128, 4096);
    env.ring_base = base;
    env.ring_log2 = 2;
    env.sb.ring_base = base;
    env.sb.ring_log2 = 2;
    bell = env.lite.post(1, REG_DOORBELL, 1, 4'hF, 1);
    void'(env.lite.post(1, REG_RING_BASE_LO, base[31:0], 4'hF, 0));
    void'(env.lite.post(1, REG_RING_BASE_HI, base[63:32], 4'hF, 0));
    void'(env.lite.post(1, REG_RING_LOG2, 2, 4'hF, 0));
    enable_txn = env.lite.post(1, REG_CONTROL, 1 << CONTROL_ENABLE, 4'hF, 0);
    job = env.make_job();
    env.submit(job);
    env.sb.visible = 1;
    while (env.reset_left > 0) @(posedge env.vif.clk);
    env.cycle_counter_clear = env.cycle;
    env.enable_expected = 1;
    while (!bell.done) @(posedge env.vif.clk);
    env.check_first_accept(bell, "doorbell");
    env.wait_done(100_000);
    vd_log::check(job.desc_ar_cycle > enable_txn.accept_cycle,
                  "descriptor fetched before ENABLE was written");
    env.final_checks();
  endtask
endclass

// Each descriptor rule broken once, and errors on the descriptor, tables and feature map
class vd_test_bad_desc extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.knobs.samples_max  = 2;
    env.knobs.features_max = 3;
  endfunction
  virtual task body();
    env.setup_ring(5);
    for (int rule = 0; rule < 18; rule++) begin
      vd_job job;
      string what;
      job = env.make_job();
      if (rule < 15) what = job.break_rule(rule);
      else begin
        env.submit(job);
        case (rule)
          15: begin
            what = "error on the descriptor";
            env.mem.add_error_range(env.sb.slot_address(job.index) + 32 * $urandom_range(3),
                                    env.sb.slot_address(job.index) + 128, 1, 0);
          end
          16: begin
            what = "error on the table descriptors";
            env.mem.add_error_range(job.table_addr, job.table_addr + 32 * job.tables, 1, 0);
          end
          default: begin
            what = "error on the feature map";
            env.mem.add_error_range(job.fmap_addr, job.fmap_addr + 8, 1, 0, RESP_DECERR);
          end
        endcase
      end
      if (rule < 15) env.submit(job);
      vd_log::info($sformatf("job %0d: %s", job.index, what));
      env.doorbell();

      // a good job between the bad ones
      env.submit(env.make_job());
      env.doorbell();
    end
    env.wait_done();
    env.final_checks();
  endtask
endclass

// JOB_DONE coalescing by count and by timer
class vd_test_coalesce extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.knobs.samples_max = 1;
    env.knobs.features_max = 2;
    env.knobs.len_max = 4;
  endfunction
  task one_job();
    env.submit(env.make_job());
    env.doorbell();
    env.wait_done();
  endtask
  task expect_done(bit value, string when);
    bit [31:0] status;
    env.read_reg(REG_INT_STATUS, status);
    vd_log::check_eq({"JOB_DONE ", when}, status[INT_JOB_DONE], value);
    env.check_irq();
  endtask
  virtual task body();
    env.setup_ring(3);
    env.write_reg(REG_INT_ENABLE, 1 << INT_JOB_DONE);
    env.write_reg(REG_COAL_COUNT, 3);
    one_job();
    one_job();
    expect_done(0, "after 2 of 3 completions");
    one_job();
    expect_done(1, "after 3 of 3 completions");
    env.write_reg(REG_INT_STATUS, 1 << INT_JOB_DONE);
    expect_done(0, "after the W1C");
    one_job();
    one_job();
    expect_done(0, "after 2 more completions");
    one_job();
    expect_done(1, "after the sixth completion");
    env.write_reg(REG_INT_STATUS, 1 << INT_JOB_DONE);

    // timer
    env.write_reg(REG_COAL_COUNT, 100);
    env.write_reg(REG_COAL_TIMER, 2000);
    one_job();
    expect_done(0, "before the coalescing timer");
    env.wait_cycles(2100);
    expect_done(1, "after the coalescing timer");
    env.write_reg(REG_INT_STATUS, 1 << INT_JOB_DONE);

    // zero acts as one
    env.write_reg(REG_COAL_TIMER, 0);
    env.write_reg(REG_COAL_COUNT, 0);
    one_job();
    expect_done(1, "with COAL_COUNT 0");
    env.write_reg(REG_COAL_COUNT, 1);
    env.final_checks();
  endtask
endclass

// 1% malformed bags, about 1% row reads with errors, then an abort under traffic
class vd_test_error_workload extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.knobs.samples_min = 8;
    env.knobs.samples_max = 8;
    env.knobs.features_min = 8;
    env.knobs.features_max = 8;
    env.knobs.tables_min = 8;
    env.knobs.tables_max = 8;
    env.knobs.one_table_per_feature = 1;
    env.knobs.beats_min = 2;
    env.knobs.beats_max = 2;
    env.knobs.len_min = 12;
    env.knobs.len_max = 28;
    env.knobs.malformed_pm = 10;
    env.knobs.rows_mask = 1 << 1;
    env.row.lat_min = 128;
    env.row.lat_max = 256;
    env.row.err_ppm = 2500;
    env.max_cycles = 1_500_000;
  endfunction
  virtual task body();
    longint unsigned rows[$];
    env.setup_ring(3);
    for (int j = 0; j < 6; j++) env.submit(env.make_job());
    foreach (env.row.row_expect[address]) rows.push_back(address);
    foreach (rows[i]) if ($urandom_range(199) == 0) env.row.poison[rows[i]] = RESP_SLVERR;
    env.doorbell();
    while (env.sb.finished_count() < 4) env.wait_cycles(64);
    abort_and_wait();
    enable();
    env.wait_done();
    env.final_checks();
  endtask
endclass

// Row port bandwidth over jobs 2 to 5 of the performance workload
class vd_test_bandwidth extends vd_test;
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
    env.row.lat_min = latency - 64;
    env.row.lat_max = latency + 64;
    env.row.interleave_pct = 30;
    env.max_cycles = 2_000_000;
  endfunction
  virtual task body();
    vd_job jobs[$];
    real busy;
    real target;
    real ceiling;
    int pooling;
    string name;
    pooling = env.knobs.len_min;
    env.setup_ring(3);
    for (int j = 0; j < 5; j++) begin
      jobs.push_back(env.make_job());
      env.submit(jobs[j]);
    end
    env.row.measure_lo = jobs[1].tbl[0].region;
    env.row.measure_hi = jobs[4].tbl[25].region + (64'd1 << 42);
    env.doorbell();
    env.wait_done();
    busy   = real'(env.row.window_beats) / real'(env.row.window_last - env.row.window_start + 1);
    target = (env.arg("LAT", 192) >= 400) ? 0.80 : 0.88;
    name   = $sformatf("row_busy_p%0d_l%0d", env.knobs.len_min, env.arg("LAT", 192));
    $display("MEASURE %s %.4f", name, busy);

    // Ceiling of the accumulator and write ports. The window closes at the last row beat, before
    // the readout of the last bags, so the share may pass it by a little.
    ceiling = real'(pooling) / real'(pooling + 1);
    if (real'(pooling) / 2.0 < ceiling) ceiling = real'(pooling) / 2.0;
    vd_log::check(busy <= ceiling + 0.005, $sformatf(
                  "%s %.4f above the port bound %.4f", name, busy, ceiling));

    // The targets are stated for the default configuration and pooling 20 and 32
    if (pooling < 20) begin
      vd_log::info($sformatf("%s: pooling %0d has no target", name, pooling));
    end else if (env.num_reads == 256 && env.num_slots == 64) begin
      vd_log::check(busy >= target, $sformatf("%s %.4f below the target %.2f", name, busy, target));
    end else vd_log::check(busy > 0.0, $sformatf("%s: no row beats in the window", name));
    env.final_checks();
  endtask
endclass

// One ID repeated through 1,024-row bags of 512-byte rows under a short watchdog
class vd_test_long_bag_wdog extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.knobs.samples_min = 2;
    env.knobs.samples_max = 2;
    env.knobs.features_min = 3;
    env.knobs.features_max = 3;
    env.knobs.tables_min = 3;
    env.knobs.tables_max = 3;
    env.knobs.beats_min = 8;
    env.knobs.beats_max = 8;
    env.knobs.long_pct = 50;
    env.knobs.empty_pct = 0;
    env.knobs.hot_pct = 95;
    env.knobs.hot_count = 1;
    env.knobs.oor_pct = 0;
    env.row.lat_min = 128;
    env.row.lat_max = 256;
    env.wdog_target = env.arg("WDOG", 1500);
    env.max_cycles = 1_500_000;
  endfunction
  virtual task body();
    run_and_check(2, 3);
  endtask
endclass

// Output write errors, record write errors and stream errors
class vd_test_write_err extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual task body();
    vd_job job;
    env.setup_ring(3);
    job = env.make_job();
    env.mem.add_error_range(job.emb_addr, job.emb_addr + 64, 0, 1);
    env.submit(job);
    job = env.make_job();
    env.mem.add_error_range(job.status_addr, job.status_addr + 32, 0, 1, RESP_DECERR);
    env.submit(job);
    job = env.make_job();
    env.mem.add_error_range(job.record_addr, job.record_addr + 32, 0, 1);
    env.submit(job);
    env.submit(env.make_job());
    env.doorbell();
    env.wait_done();
    env.final_checks();
  endtask
endclass

// Errors on offset, ID and weight beats
class vd_test_stream_err extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.knobs.samples_max = 6;
    env.mem.r_err_ppm = 20_000;
  endfunction
  virtual task body();
    env.sb.items_exact = 0;
    env.setup_ring(3);
    for (int j = 0; j < 4; j++) begin
      vd_job job;
      job = env.make_job();
      if (job.bags() > 2) begin
        longint unsigned address;
        address = job.offsets_addr + 4 * $urandom_range(job.bags() - 1);
        env.mem.add_error_range(address & ~64'h1F, (address & ~64'h1F) + 32, 1, 0);
      end
      env.submit(job);
      env.doorbell();
    end
    env.wait_done();
    env.final_checks();
  endtask
endclass

// Register reset values, access types, strobes, same-cycle access and counter clear
class vd_test_regs extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction

  task rw_field(bit [11:0] address, bit [31:0] mask, string name);
    bit [31:0] value;
    bit [31:0] previous;
    bit [ 3:0] strb;
    env.read_reg(address, previous);
    for (int i = 0; i < 4; i++) begin
      value = $urandom;
      strb  = (i == 0) ? 4'hF : 4'($urandom);
      env.write_reg(address, value, strb);
      for (int b = 0; b < 4; b++) if (strb[b]) previous[8*b+:8] = value[8*b+:8];
      env.expect_reg(address, previous, mask, name);
    end
  endtask

  virtual task body();
    bit [31:0] value;
    vd_lite_txn read_txn;
    vd_lite_txn write_txn;
    bit [11:0] read_only[$];
    bit [31:0] saved[$];

    // RESET OF THREE EDGES, ACCESSES IN ITS FIRST CYCLE
    env.reset_left = 4;
    @(posedge env.vif.clk);
    read_txn  = env.lite.post(0, REG_STATUS, 0, 0, 1);
    write_txn = env.lite.post(1, REG_UNMAPPED_GAP, '1, 4'hF, 1);
    while (env.reset_left > 0) @(posedge env.vif.clk);
    env.cycle_counter_clear = env.cycle;
    while (!read_txn.done || !write_txn.done) @(posedge env.vif.clk);
    env.check_first_accept(read_txn, "STATUS read");
    env.check_first_accept(write_txn, "unmapped write");
    vd_log::check_eq("STATUS.SWEEP in the first cycle after reset", read_txn.rdata[STATUS_SWEEP],
                     1);
    vd_log::check_eq("STATUS.BUSY in the first cycle after reset", read_txn.rdata[STATUS_BUSY], 0);
    vd_log::check_eq("STATUS.ENABLED in the first cycle after reset",
                     read_txn.rdata[STATUS_ENABLED], 0);

    // reset values
    env.wait_cycles(env.num_reads + 40);
    env.expect_reg(REG_ID, ID_VALUE, '1, "ID");
    env.expect_reg(REG_CONFIG0, {16'(env.num_slots), 16'(env.num_reads)}, '1, "CONFIG0");
    env.expect_reg(REG_CONFIG1, {8'(MAX_FANOUT), 8'(env.tile_dim), 16'(env.cache_kb)}, '1,
                   "CONFIG1");
    env.expect_reg(REG_VERSION, VERSION_VALUE, '1, "VERSION");
    env.expect_reg(REG_CONFIG2, env.row_ports, '1, "CONFIG2");
    env.expect_reg(REG_CONTROL, 0, 32'h7, "CONTROL");
    env.expect_reg(REG_STATUS, 1 << STATUS_IDLE, 32'h1F, "STATUS after the sweep");
    env.expect_reg(REG_RING_BASE_LO, 0, '1, "RING_BASE_LO");
    env.expect_reg(REG_RING_BASE_HI, 0, '1, "RING_BASE_HI");
    env.expect_reg(REG_RING_LOG2, 0, 32'hF, "RING_LOG2");
    env.expect_reg(REG_DOORBELL, 0, 32'hFFFF, "DOORBELL");
    env.expect_reg(REG_CONSUMER, 0, 32'hFFFF, "CONSUMER");
    env.expect_reg(REG_INT_STATUS, 0, 32'hF, "INT_STATUS");
    env.expect_reg(REG_INT_ENABLE, 0, 32'hF, "INT_ENABLE");
    env.expect_reg(REG_COAL_COUNT, 1, 32'hFFFF, "COAL_COUNT");
    env.expect_reg(REG_COAL_TIMER, 0, '1, "COAL_TIMER");
    env.expect_reg(REG_WDOG_CYCLES, 100_000, '1, "WDOG_CYCLES");
    for (bit [11:0] address = REG_CNT_BUSY; address <= REG_CNT_ROW1_HOLD; address += 4) begin
      if (address == REG_UNMAPPED_GAP) continue;
      env.expect_reg(address, 0, '1, $sformatf("counter 0x%03h", address));
    end

    // read-write fields with strobes
    rw_field(REG_RING_BASE_LO, 32'hFFFF_FF80, "RING_BASE_LO");
    rw_field(REG_RING_BASE_HI, '1, "RING_BASE_HI");
    rw_field(REG_INT_ENABLE, 32'hF, "INT_ENABLE");
    rw_field(REG_COAL_COUNT, 32'hFFFF, "COAL_COUNT");
    rw_field(REG_COAL_TIMER, '1, "COAL_TIMER");
    rw_field(REG_WDOG_CYCLES, '1, "WDOG_CYCLES");
    env.write_reg(REG_RING_LOG2, 7);
    env.expect_reg(REG_RING_LOG2, 7, 32'hF, "RING_LOG2");
    env.write_reg(REG_RING_LOG2, 0);
    env.expect_reg(REG_RING_BASE_LO, 0, 32'h7F, "RING_BASE_LO bits 6:0");

    // read-only registers ignore writes
    read_only = '{
        REG_ID,
        REG_CONFIG0,
        REG_CONFIG1,
        REG_VERSION,
        REG_STATUS,
        REG_CONSUMER,
        REG_CNT_ROW_AR,
        REG_CNT_BAGS,
        REG_ERR_SAT,
        REG_ERR_RECORD,
        REG_ERR_INTER_SAT,
        REG_ERR_QPARAM,
        REG_CNT_DQ_CLAMP,
        REG_ERR_BAD_IDS,
        REG_CNT_ROW1_AR,
        REG_CNT_ROW1_HOLD,
        REG_CONFIG2
    };
    foreach (read_only[i]) begin
      env.read_reg(read_only[i], value);
      saved.push_back(value);
      env.write_reg(read_only[i], ~value);
    end
    foreach (read_only[i]) env.expect_reg(read_only[i], saved[i], '1, "read-only after a write");

    // unmapped addresses
    begin
      bit [11:0] unmapped[$];
      unmapped = '{REG_UNMAPPED_GAP, REG_CONFIG2 + 12'h4, 12'h100, 12'h800, 12'hFFC};
      foreach (unmapped[i]) begin
        env.write_reg(unmapped[i], 32'hFFFF_FFFF);
        env.expect_reg(unmapped[i], 0, '1, "unmapped");
      end
    end

    // a read and a write of one register in the same cycle
    env.write_reg(REG_COAL_TIMER, 32'h0000_0AAA);
    @(posedge env.vif.clk);
    read_txn  = env.lite.post(0, REG_COAL_TIMER, 0, 0, 1);
    write_txn = env.lite.post(1, REG_COAL_TIMER, 32'h0000_0555, 4'hF, 1);
    while (!read_txn.done || !write_txn.done) @(posedge env.vif.clk);
    vd_log::check_eq("read in the cycle of a write returns the old value", read_txn.rdata, 32'hAAA);
    env.expect_reg(REG_COAL_TIMER, 32'h555, '1, "COAL_TIMER after the same-cycle write");
    env.write_reg(REG_COAL_TIMER, 0);
    env.coal_timer = 0;

    // abort with no job: ABORT_DONE, W1C and the interrupt
    env.write_reg(REG_INT_ENABLE, 1 << INT_ABORT_DONE);
    env.write_reg(REG_CONTROL, (1 << CONTROL_ENABLE) | (1 << CONTROL_ABORT));
    env.sb.note_abort();
    env.wait_cycles(50);
    env.expect_reg(REG_INT_STATUS, 1 << INT_ABORT_DONE, 32'hF, "INT_STATUS after an idle abort");
    env.expect_reg(REG_CONTROL, 0, 32'h7, "CONTROL after an idle abort");
    vd_log::check_eq("irq with ABORT_DONE enabled", env.irq_level, 1);
    env.write_reg(REG_INT_STATUS, 0);
    env.expect_reg(REG_INT_STATUS, 1 << INT_ABORT_DONE, 32'hF, "INT_STATUS after writing zero");
    env.write_reg(REG_INT_STATUS, 1 << INT_ABORT_DONE);
    env.expect_reg(REG_INT_STATUS, 0, 32'hF, "INT_STATUS after W1C");
    env.wait_cycles(3);
    vd_log::check_eq("irq after W1C", env.irq_level, 0);
    env.write_reg(REG_INT_ENABLE, 0);

    // one small job, then clear the counters
    env.knobs.samples_max = 1;
    env.knobs.features_max = 2;
    env.knobs.len_max = 4;
    env.setup_ring(2);
    env.run_jobs(1);
    env.wait_done();
    env.final_checks();
    env.write_reg(REG_CONTROL, (1 << CONTROL_ENABLE) | (1 << CONTROL_CLR_COUNTERS));
    env.expect_reg(REG_CONTROL, 1, 32'h7, "CONTROL after CLR_COUNTERS");
    for (bit [11:0] address = REG_CNT_BUSY; address <= REG_CNT_ROW1_HOLD; address += 4) begin
      if (address == REG_UNMAPPED_GAP) continue;
      env.expect_reg(address, 0, '1, $sformatf("counter 0x%03h after CLR_COUNTERS", address));
    end
  endtask
endclass

// Sweep flag, ignored address bits, strobes on W1S and W1C bits, idle ring and a second abort
class vd_test_reg_edges extends vd_test;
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
    env.row.lat_min = 1500;
    env.row.lat_max = 1900;
  endfunction

  task expect_int_status(bit [31:0] expected, string when);
    env.expect_reg(REG_INT_STATUS, expected, 32'hF, {"INT_STATUS ", when});
  endtask

  virtual task body();
    bit [31:0] value;
    longint sweep_end;
    longint core_start;
    longint reads_before;
    vd_lite_txn txn;

    // sweep flag
    env.read_reg(REG_STATUS, value, 1);
    vd_log::check_eq("STATUS.SWEEP in the first read after reset", value[STATUS_SWEEP], 1);
    sweep_end = -1;
    while (sweep_end < 0 && env.cycle - env.release_cycle < 4 * env.num_reads + 200) begin
      txn = env.lite.post(0, REG_STATUS, 0, 0, 1);
      while (!txn.done) @(posedge env.vif.clk);
      if (!txn.rdata[STATUS_SWEEP]) sweep_end = txn.accept_cycle;
    end
    // The sweep counts from the core's first edge out of reset, and the polling reads add up to
    // three cycles.
    core_start = env.release_cycle + RESET_DEPTH + 1;
    vd_log::info($sformatf("SWEEP seen clear %0d cycles after the core left reset",
                           sweep_end - core_start));
    vd_log::check(sweep_end >= 0 && sweep_end - core_start <= env.num_reads + 8 + 3, $sformatf(
                  "SWEEP still set %0d cycles after the core left reset, NUM_READS %0d",
                  sweep_end - core_start,
                  env.num_reads
                  ));

    // address bits 1:0 are ignored
    env.write_reg(REG_COAL_TIMER | 12'h3, 32'h0000_1357);
    env.expect_reg(REG_COAL_TIMER, 32'h0000_1357, '1, "COAL_TIMER written at offset 0x03B");
    env.expect_reg(REG_COAL_TIMER | 12'h2, 32'h0000_1357, '1, "COAL_TIMER read at offset 0x03A");
    env.write_reg(REG_COAL_TIMER | 12'h1, 0);
    env.expect_reg(REG_COAL_TIMER, 0, '1, "COAL_TIMER written at offset 0x039");

    // strobes guard the W1S and W1C bits
    env.write_reg(REG_CONTROL, 1 << CONTROL_ABORT, 4'b0000);
    env.write_reg(REG_CONTROL, 1 << CONTROL_ABORT, 4'b1110);
    env.wait_cycles(60);
    expect_int_status(0, "after ABORT written without its strobe");
    env.expect_reg(REG_STATUS, 0, 1 << STATUS_ABORTING, "STATUS.ABORTING");
    env.write_reg(REG_CONTROL, (1 << CONTROL_ABORT), 4'b0001);
    env.sb.note_abort();
    env.wait_cycles(60);
    expect_int_status(1 << INT_ABORT_DONE, "after an idle abort");
    env.write_reg(REG_INT_STATUS, 32'hF, 4'b1110);
    expect_int_status(1 << INT_ABORT_DONE, "after W1C without the strobe of byte 0");
    env.write_reg(REG_INT_STATUS, 1 << INT_ABORT_DONE, 4'b0001);
    expect_int_status(0, "after W1C with the strobe of byte 0");
    env.write_reg(REG_RING_LOG2, 32'h0000_0300, 4'b0010);
    env.expect_reg(REG_RING_LOG2, 0, 32'hF, "RING_LOG2 after a write of byte 1 only");

    // RING_LOG2 of zero holds the ring idle
    env.write_reg(REG_RING_BASE_LO, 32'h0000_4000);
    env.write_reg(REG_CONTROL, 1 << CONTROL_ENABLE);
    reads_before = env.mem.read_bursts;
    env.write_reg(REG_DOORBELL, 1);
    env.wait_cycles(400);
    vd_log::check(env.mem.read_bursts == reads_before, $sformatf(
                  "%0d 256-bit reads with RING_LOG2 zero", env.mem.read_bursts - reads_before));
    env.expect_reg(REG_STATUS, 0, 1 << STATUS_BUSY, "STATUS.BUSY with RING_LOG2 zero");
    env.expect_reg(REG_CONSUMER, 0, 32'hFFFF, "CONSUMER with RING_LOG2 zero");
    env.write_reg(REG_DOORBELL, 0);
    env.write_reg(REG_CONTROL, 0);

    // a second ABORT while the first runs is ignored
    env.setup_ring(3);
    for (int j = 0; j < 2; j++) env.submit(env.make_job());
    env.doorbell();
    wait_outstanding(env.num_reads / 2, 20_000);
    fork
      abort_and_wait();
      begin
        env.wait_cycles(40);
        env.read_reg(REG_STATUS, value);
        vd_log::check_eq("STATUS.ABORTING before the second ABORT", value[STATUS_ABORTING], 1);
        env.write_reg(REG_CONTROL, 1 << CONTROL_ABORT);
      end
    join
    env.write_reg(REG_INT_STATUS, 1 << INT_ABORT_DONE);
    env.abort_done_expected = 0;
    env.wait_cycles(3000);

    // the aborted records set JOB_DONE and JOB_ERROR
    env.expect_reg(REG_INT_STATUS, 0, 1 << INT_ABORT_DONE,
                   "INT_STATUS.ABORT_DONE 3,000 cycles after the first abort ended");
    env.expect_reg(REG_STATUS, 0, 1 << STATUS_ABORTING, "STATUS.ABORTING after the abort");
    env.row.lat_min = 20;
    env.row.lat_max = 80;
    enable();
    env.submit(env.make_job());
    env.doorbell();
    env.wait_done();
    env.final_checks();
  endtask
endclass

// Rings of two entries and of 2^15 entries, with the ring moved while idle
class vd_test_ring_edges extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.knobs.samples_max = 2;
    env.knobs.features_max = 3;
    env.knobs.len_max = 6;
  endfunction
  virtual task body();
    // one job at most in a ring of two
    env.setup_ring(1);
    env.run_jobs(5);
    env.wait_done();
    env.expect_reg(REG_CONSUMER, 5, 32'hFFFF, "CONSUMER after five jobs in a ring of two");

    // ring moved while idle, indices carrying on
    env.setup_ring(15, 0);
    env.submit(env.make_job());
    env.submit(env.make_job());
    env.doorbell();
    env.submit(env.make_job());
    env.doorbell();
    env.wait_done();

    // back to a ring of two at a new base
    env.setup_ring(1, 0);
    env.run_jobs(3);
    env.wait_done();
    env.final_checks();
  endtask
endclass

// 64 features on 64 tables
class vd_test_wide_job extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.knobs.samples_min = 1;
    env.knobs.samples_max = 3;
    env.knobs.features_min = 64;
    env.knobs.features_max = 64;
    env.knobs.tables_min = 64;
    env.knobs.tables_max = 64;
    env.knobs.len_max = 5;
    env.knobs.beats_max = 3;
    env.knobs.one_table_per_feature = 1;
  endfunction
  virtual task body();
    env.setup_ring(3);
    for (int j = 0; j < 2; j++) env.submit(env.make_job());

    // the second job shares its tables out of order
    env.knobs.one_table_per_feature = 0;
    env.knobs.bad_table_num_pct = 5;
    env.submit(env.make_job());
    env.doorbell();
    env.wait_done();
    env.final_checks();
  endtask
endclass

// Completion counting with bad descriptors, the timer's delay, and a timer the count overtakes
class vd_test_coal_edges extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.knobs.samples_max = 1;
    env.knobs.features_max = 2;
    env.knobs.len_max = 4;
  endfunction
  task expect_done(bit value, string when);
    bit [31:0] status;
    env.read_reg(REG_INT_STATUS, status);
    vd_log::check_eq({"JOB_DONE ", when}, status[INT_JOB_DONE], value);
  endtask
  task timer_delay(int timer);
    vd_job  job;
    longint delay;
    env.write_reg(REG_COAL_TIMER, timer);
    env.irq_rise_cycle = -1;
    job = env.make_job();
    env.submit(job);
    env.doorbell();
    env.wait_done();
    env.wait_cycles(timer + 40);
    delay = env.irq_rise_cycle - job.record_b_cycle;
    vd_log::info($sformatf("COAL_TIMER %0d: irq %0d cycles after the record's B", timer, delay));
    vd_log::check(env.irq_rise_cycle >= 0 && delay >= timer + 1 && delay <= timer + 1 + 12,
                  $sformatf("COAL_TIMER %0d: irq %0d cycles after the record's B", timer, delay));
    env.write_reg(REG_INT_STATUS, 1 << INT_JOB_DONE);
  endtask
  virtual task body();
    vd_job job;
    env.setup_ring(3);
    env.write_reg(REG_INT_ENABLE, 1 << INT_JOB_DONE);

    // bad descriptors count as completions
    env.write_reg(REG_COAL_COUNT, 3);
    for (int j = 0; j < 2; j++) begin
      job = env.make_job();
      void'(job.break_rule(j == 0 ? 2 : 8));
      env.submit(job);
      env.doorbell();
      env.wait_done();
    end
    expect_done(0, "after 2 of 3 completions, both bad descriptors");
    env.run_jobs(1);
    env.wait_done();
    expect_done(1, "after 3 of 3 completions, two of them bad descriptors");
    env.check_jobs();
    env.write_reg(REG_INT_STATUS, 1 << INT_JOB_ERROR | 1 << INT_JOB_DONE);
    env.sb.any_error_job = 0;

    // the timer's delay after one completion
    env.write_reg(REG_COAL_COUNT, 100);
    timer_delay(1);
    timer_delay(37);
    timer_delay(300);

    // the count sets JOB_DONE first and leaves no completion for the timer
    env.write_reg(REG_COAL_COUNT, 2);
    env.write_reg(REG_COAL_TIMER, 3000);
    env.submit(env.make_job());
    env.submit(env.make_job());
    env.doorbell();
    env.wait_done();
    expect_done(1, "after 2 of 2 completions");
    env.write_reg(REG_INT_STATUS, 1 << INT_JOB_DONE);
    env.wait_cycles(3500);
    expect_done(0, "after the timer would have run out, with no uncounted completion");
    env.write_reg(REG_COAL_TIMER, 0);
    env.write_reg(REG_COAL_COUNT, 1);
    env.run_jobs(1);
    env.wait_done();
    env.final_checks();
  endtask
endclass

// JOB_DONE set in the cycle a W1C write clears it stays set
class vd_test_w1c_race extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction
  virtual function void configure();
    env.knobs.samples_max = 1;
    env.knobs.features_max = 1;
    env.knobs.len_max = 2;
    env.knobs.empty_pct = 30;
    env.lite.delay_max = 0;
  endfunction
  virtual task body();
    vd_job job;
    vd_job raced[$];
    int delay;
    int delays[$];
    int first;
    bit done;
    int close_clears;
    longint clears[$];
    env.setup_ring(4);
    env.write_reg(REG_INT_ENABLE, 1 << INT_JOB_DONE);
    env.trace_irq = 1;

    // delay from a record's B to the interrupt, with no W1C near it
    for (int j = 0; j < 4; j++) begin
      env.irq_rise_cycle = -1;
      job = env.make_job();
      env.submit(job);
      env.doorbell();
      env.wait_done();
      env.wait_cycles(20);
      delays.push_back(int'(env.irq_rise_cycle - job.record_b_cycle));
      env.write_reg(REG_INT_STATUS, 1 << INT_JOB_DONE);
    end
    vd_log::info($sformatf("record B to irq: %p", delays));
    foreach (delays[i])
      vd_log::check(delays[i] == delays[0] && delays[0] > 0, $sformatf(
                    "record B to irq varies or is not positive: %p", delays));
    delay = delays[0];

    // completions under back-to-back W1C writes
    first = env.sb.jobs.size();
    done  = 0;
    fork
      begin
        for (int j = 0; j < 40; j++) begin
          job = env.make_job();
          env.submit(job);
          raced.push_back(job);
          env.doorbell(1);
        end
        env.wait_done();
        done = 1;
      end
      while (!done) begin
        vd_lite_txn txn;
        txn = env.lite.post(1, REG_INT_STATUS, 1 << INT_JOB_DONE, 4'hF, 1);
        while (!txn.done) @(posedge env.vif.clk);
        clears.push_back(txn.accept_cycle);
      end
    join
    env.wait_cycles(delay + 4);
    close_clears = 0;
    foreach (raced[i]) begin
      longint at;
      at = raced[i].record_b_cycle + delay;
      vd_log::check(
          env.irq_trace.exists(at) && env.irq_trace[at], $sformatf(
          "job %0d: irq low %0d cycles after its record's B (cycle %0d)", raced[i].index, delay, at
          ));
      foreach (clears[c]) if (clears[c] >= at - 4 && clears[c] <= at) close_clears++;
    end
    vd_log::info($sformatf(
                 "%0d W1C writes, %0d of them within 4 cycles before a completion's irq",
                 clears.size(),
                 close_clears
                 ));
    vd_log::check(close_clears >= 3, $sformatf("only %0d W1C writes met a completion", close_clears
                  ));
    env.trace_irq = 0;
    env.check_jobs();
    env.write_reg(REG_INT_STATUS, 1 << INT_JOB_DONE);
    env.write_reg(REG_INT_ENABLE, 0);
    env.sb.any_record = 0;
    env.final_checks();
  endtask
endclass

function vd_test make_test(string name, vd_env env);
  vd_test_smoke smoke;
  vd_test_jobs jobs;
  vd_test_cross4k cross4k;
  vd_test_two_jobs two_jobs;
  vd_test_poison poison;
  vd_test_abort abort_test;
  vd_test_fetch_err_long fetch_err_long;
  vd_test_merge merge;
  vd_test_wdog wdog;
  vd_test_abort_write abort_write;
  vd_test_reset_traffic reset_traffic;
  vd_test_doorbell_first doorbell_first;
  vd_test_bad_desc bad_desc;
  vd_test_coalesce coalesce;
  vd_test_error_workload error_workload;
  vd_test_bandwidth bandwidth;
  vd_test_long_bag_wdog long_bag_wdog;
  vd_test_write_err write_err;
  vd_test_stream_err stream_err;
  vd_test_regs regs;
  vd_test_reg_edges reg_edges;
  vd_test_ring_edges ring_edges;
  vd_test_wide_job wide_job;
  vd_test_coal_edges coal_edges;
  vd_test_w1c_race w1c_race;
  if (name inside {"inter_abort_reads", "inter_abort_tile", "inter_abort_writer",
                   "inter_abort_ring"}) begin
    return make_abort_test(name, env);
  end
  if (name inside {"format_merged_nonfinite", "format_qparam_causes", "inter_out_full"}) begin
    return make_carry_test(name, env);
  end
  if (name.substr(0, 12) == "counter_wrap_" || name inside {"read_write_race", "counter_bad_ids"}) begin
    return make_counter_test(name, env);
  end
  if (name.len() > 6 && name.substr(0, 5) == "cache_") return make_cache_test(name, env);
  if (name.substr(0, 6) == "stripe_") return make_stripe_test(name, env);
  if (name.substr(0, 5) == "ports_") return make_stripe_err_test(name, env);
  if (name.substr(0, 5) == "inter_") return make_inter_test(name, env);
  if (name.substr(0, 4) == "zipf_") return make_zipf_test(name, env);
  if (name.substr(0, 6) == "review_") return make_review_test(name, env);
  if (name.substr(0, 10) == "reset_pulse") return make_reset_test(name, env);
  if (name.substr(0, 5) == "stall_") return make_stall_test(name, env);
  if (name inside {"format_cross4k", "format_row_err", "format_wdog", "format_abort",
                   "format_reset", "format_int4_repeat", "format_int4_one_row",
                   "format_error_workload", "format_bandwidth"}) begin
    return make_format_err_test(name, env);
  end
  if (name.substr(0, 6) == "format_") return make_format_test(name, env);
  if (name inside {"packed_limits", "packed_validation", "packed_decode", "packed_gaps",
                   "packed_stream_err", "packed_long_broken", "packed_abort", "packed_reset",
                   "packed_error_workload"}) begin
    return make_packed_err_test(name, env);
  end
  if (name.substr(0, 6) == "packed_") begin
    vd_test packed_test;
    packed_test = make_packed_test(name, env);
    if (packed_test != null) return packed_test;
  end
  if (name inside {"corner_merged_error", "corner_bag_extremes", "corner_abort_full",
                   "corner_abort_full_oldest", "corner_evict_race", "cover_tables"}) begin
    return make_corner_test(name, env);
  end
  case (name)
    "smoke": begin
      smoke = new(env);
      return smoke;
    end
    "jobs", "modes", "policies", "hash", "mixed_rows", "repeat_ids", "bag_extremes", "bad_tables",
        "malformed", "backpressure", "random": begin
      jobs = new(env, name);
      return jobs;
    end
    "cross4k": begin
      cross4k = new(env);
      return cross4k;
    end
    "two_jobs": begin
      two_jobs = new(env);
      return two_jobs;
    end
    "poison": begin
      poison = new(env);
      return poison;
    end
    "abort": begin
      abort_test = new(env);
      return abort_test;
    end
    "fetch_err_long": begin
      fetch_err_long = new(env);
      return fetch_err_long;
    end
    "merge_first_beat", "merge_expiry", "merge_abort": begin
      merge = new(env, name.substr(6, name.len() - 1));
      return merge;
    end
    "wdog_race": begin
      wdog = new(env);
      return wdog;
    end
    "abort_write": begin
      abort_write = new(env);
      return abort_write;
    end
    "reset_traffic": begin
      reset_traffic = new(env);
      return reset_traffic;
    end
    "doorbell_first": begin
      doorbell_first = new(env);
      return doorbell_first;
    end
    "bad_desc": begin
      bad_desc = new(env);
      return bad_desc;
    end
    "coalesce": begin
      coalesce = new(env);
      return coalesce;
    end
    "error_workload": begin
      error_workload = new(env);
      return error_workload;
    end
    "bandwidth": begin
      bandwidth = new(env);
      return bandwidth;
    end
    "long_bag_wdog": begin
      long_bag_wdog = new(env);
      return long_bag_wdog;
    end
    "write_err": begin
      write_err = new(env);
      return write_err;
    end
    "stream_err": begin
      stream_err = new(env);
      return stream_err;
    end
    "regs": begin
      regs = new(env);
      return regs;
    end
    "reg_edges": begin
      reg_edges = new(env);
      return reg_edges;
    end
    "ring_edges": begin
      ring_edges = new(env);
      return ring_edges;
    end
    "wide_job": begin
      wide_job = new(env);
      return wide_job;
    end
    "coal_edges": begin
      coal_edges = new(env);
      return coal_edges;
    end
    "w1c_race": begin
      w1c_race = new(env);
      return w1c_race;
    end
    default: return make_gaps_test(name, env);
  endcase
endfunction
