// INTERACTION JOB GENERATOR
class vd_inter_gen;
  int project_pct = 0;
  int cols_min = 1;
  int cols_max = MAX_PROJ_COLS;
  int diag = -1;  // -1 random, else the bit
  int int32 = -1;
  int wide_scale_pct = 10;  // multiplier and shift drawn from their whole ranges

  function void apply(vd_job job, vd_alloc alloc);
    vd_inter_shape shape;
    int r0;
    int cols;
    longint unsigned size;
    job.control[JC_INTERACT] = 1;
    job.control[JC_PROJECT] = $urandom_range(99) < project_pct;
    job.control[JC_DIAG] = diag < 0 ? $urandom_range(1) : diag;
    job.control[JC_INT32] = int32 < 0 ? $urandom_range(1) : int32;
    r0 = job.r0();
    cols = $urandom_range(cols_max, cols_min);
    if (64 * r0 * cols > MAX_WEIGHT_BYTES) cols = MAX_WEIGHT_BYTES / (64 * r0);
    job.proj_cols   = job.control[JC_PROJECT] ? 16'(cols) : 16'($urandom);

    // Gram values of about 2^12 * sqrt(D) land around INT8, so some saturate
    job.inter_mult  = $urandom_range(32'h7FFF_FFFF, 32'h1000_0000);
    job.inter_shift = 8'($clog2(64 * r0) / 2 + $urandom_range(8, 2));
    if ($urandom_range(99) < wide_scale_pct) begin
      job.inter_mult  = $urandom;
      job.inter_shift = 8'($urandom_range(31, 0));
    end
    shape = job.inter_shape();

    // dense vectors, output and weights
    size = longint'(job.samples) * shape.depth();
    job.dense = new[size];
    foreach (job.dense[i]) job.dense[i] = byte'($urandom);
    job.dense_addr = alloc.take(size, 64);
    size = longint'(job.samples) * shape.sample_bytes();
    job.inter_addr = alloc.take(size + 32, 64) + 32 * $urandom_range(1);
    job.proj_weights.delete();
    if (shape.project) begin
      job.proj_weights = new[shape.weight_bytes()];
      foreach (job.proj_weights[i]) job.proj_weights[i] = byte'($urandom);
      job.proj_addr = alloc.take(shape.weight_bytes(), 64);
    end
  endfunction
endclass

// Zipf ranks over 1..N by rejection (Devroye), deterministic per seed
class vd_zipf;
  real alpha;
  longint unsigned count;

  function new(real alpha, longint unsigned count);
    this.alpha = alpha;
    this.count = count;
  endfunction

  static function real uniform();
    return (real'($urandom) + 1.0) / 4294967297.0;
  endfunction

  function longint unsigned rank();
    real b;
    real x;
    real t;
    b = 2.0 ** (alpha - 1.0);
    forever begin
      real u;
      real v;
      u = uniform();
      v = uniform();
      x = $floor(u ** (-1.0 / (alpha - 1.0)));
      if (x < 1.0 || x > real'(count)) continue;
      t = (1.0 + 1.0 / x) ** (alpha - 1.0);
      if (v * x * (t - 1.0) / (b - 1.0) <= t / b) return longint'(x);
    end
  endfunction
endclass

// INTERACTION TESTS
class vd_test_inter extends vd_test;
  string variant;
  vd_inter_gen gen;
  longint stall_count;
  longint busy_count;
  bit check_sample_count;  // a few cases own the CNT_SAMPLES check

  function new(vd_env env, string variant);
    super.new(env);
    this.variant = variant;
    gen = new();
  endfunction

  virtual function void configure();
    env.knobs.samples_min = 2;
    env.knobs.samples_max = 6;
    env.knobs.features_min = 1;
    env.knobs.features_max = 8;
    env.knobs.tables_max = 4;
    env.knobs.len_max = 12;
    env.knobs.oor_pct = 5;
    env.row.lat_min = 20;
    env.row.lat_max = 120;
    gen.project_pct = env.arg("PROJECT", 0);
    gen.cols_min = env.arg("COLS_MIN", 1);
    gen.cols_max = env.arg("COLS_MAX", MAX_PROJ_COLS);
    gen.diag = env.arg("DIAG", -1);
    gen.int32 = env.arg("INT32", -1);
    check_sample_count = variant inside {"gram", "random", "reset", "stall"};
    case (variant)
      "gram":  ;
      "proj16": begin
        gen.project_pct = 100;
        gen.cols_min = 16;
        gen.cols_max = 16;
      end
      "proj_odd": begin
        gen.project_pct = 100;
        env.knobs.beats_max = 3;
      end
      "rows2": begin
        env.knobs.features_max = 1;
        env.knobs.samples_max = 12;
        gen.project_pct = 50;
      end
      "rows32": begin
        env.knobs.features_min = 31;
        env.knobs.features_max = 31;
        env.knobs.tables_max = 8;
        env.knobs.samples_max = 3;
        env.knobs.len_max = 4;
        gen.project_pct = 50;
        gen.cols_max = 40;
      end
      "mixed_rows": begin
        env.knobs.features_min = 4;
        env.knobs.features_max = 12;
        env.knobs.tables_min = 4;
        env.knobs.tables_max = 10;
        gen.project_pct = 50;
        gen.cols_max = 24;
      end
      "bad_bags": begin
        env.knobs.malformed_pm = 150;
        env.knobs.bad_table_pct = 15;
        env.knobs.bad_table_num_pct = 10;
        env.knobs.size_mismatch_pct = 10;
        env.knobs.oor_pct = 20;
        env.knobs.policy_mask = 1 << POLICY_ERROR | 1 << POLICY_ZERO;
        gen.project_pct = 50;
        gen.cols_max = 20;
      end
      "random": begin
        env.knobs.features_max = 20;
        env.knobs.samples_max = 8;
        env.knobs.malformed_pm = 20;
        env.knobs.bad_table_pct = 5;
        gen.project_pct = 50;
        gen.cols_max = 64;
        env.row.err_ppm = 2000;
        env.mem.r_err_ppm = 2000;
        env.mem.r_err_id_mask |= 1 << STREAM_DENSE | 1 << STREAM_PROJ;
      end
      default: ;
    endcase
  endfunction

  // A job number of 0 to 3 picks the diagonal and output width, so the first four jobs
  // cover every combination
  function vd_job make_job(int project = -1, int number = -1);
    vd_job job;
    vd_inter_gen pinned;
    pinned = new gen;
    if (project >= 0) pinned.project_pct = project ? 100 : 0;
    if (number >= 0 && number < 4) begin
      if (gen.diag < 0) pinned.diag = number % 2;
      if (gen.int32 < 0) pinned.int32 = number / 2;
    end
    job = env.make_job();
    pinned.apply(job, env.alloc);
    return job;
  endfunction

  task submit(vd_job job);
    env.submit(job);
    vd_log::info($sformatf(
                 "%s: %s, emb 0x%0h dense 0x%0h inter 0x%0h proj 0x%0h",
                 job.describe(),
                 job.inter_shape().describe(),
                 job.emb_addr,
                 job.dense_addr,
                 job.inter_addr,
                 job.proj_addr
                 ));
  endtask

  task check_all();
    env.final_checks();
    check_samples();
  endtask

  // CNT_SAMPLES, and the tile stall share of busy cycles
  task check_samples();
    bit [31:0] value;
    env.read_reg(REG_CNT_SAMPLES, value);
    vd_log::info($sformatf(
                 "CNT_SAMPLES %0d, samples written %0d%s",
                 value,
                 env.sb.inter.samples_written,
                 env.sb.inter.samples_exact ? "" : " (inexact)"
                 ));
    if (check_sample_count && env.sb.inter.samples_exact) begin
      vd_log::check_eq("CNT_SAMPLES", value, env.sb.inter.samples_written);
    end
    env.read_reg(REG_CNT_TILE_STALL, value);
    stall_count = value;
    env.read_reg(REG_CNT_BUSY, value);
    busy_count = value;
    vd_log::check(stall_count <= busy_count, $sformatf(
                  "CNT_TILE_STALL %0d above CNT_BUSY %0d", stall_count, busy_count));
    vd_log::info($sformatf(
                 "interaction samples checked %0d, dense errors %0d, weight error jobs %0d, saturated INT8 values %0d, tile stall %0d of %0d busy cycles",
                 env.sb.inter.samples_checked,
                 env.sb.inter.dense_errors,
                 env.sb.inter.weight_error_jobs,
                 env.sb.inter.saturated,
                 stall_count,
                 busy_count
                 ));
    vd_log::check(env.sb.inter.samples_checked > 0, "no interaction sample was checked");
  endtask

  virtual task body();
    int count;
    count = env.arg("JOBS", 4);
    env.setup_ring(3);
    for (int j = 0; j < count; j++) begin
      vd_job job;
      job = make_job(-1, j);
      submit(job);
      env.doorbell();
    end
    env.wait_done();
    check_all();
  endtask
endclass

// Projection jobs back to back with their own weights, each fetched while the one before
// still projects
class vd_test_inter_two_proj extends vd_test_inter;
  function new(vd_env env);
    super.new(env, "two_proj");
  endfunction

  virtual function void configure();
    super.configure();
    env.knobs.samples_min = 10;
    env.knobs.samples_max = 10;
    env.knobs.features_min = 20;
    env.knobs.features_max = 20;
    env.knobs.beats_min = 4;
    env.knobs.beats_max = 4;
    env.knobs.len_min = 1;
    env.knobs.len_max = 2;
    gen.cols_min = 48;
    gen.cols_max = 48;
  endfunction

  virtual task body();
    vd_job jobs[$];
    env.setup_ring(3);
    for (int j = 0; j < 3; j++) begin
      jobs.push_back(make_job(1));
      submit(jobs[j]);
    end
    env.doorbell();
    env.wait_done();
    vd_log::check(jobs[1].desc_ar_cycle < jobs[0].record_aw_cycle, $sformatf(
                  "second projection job fetched at %0d, after the first record at %0d",
                  jobs[1].desc_ar_cycle,
                  jobs[0].record_aw_cycle
                  ));
    check_all();
  endtask
endclass

// Dense vector and projection weight read errors
class vd_test_inter_errors extends vd_test_inter;
  function new(vd_env env, string variant);
    super.new(env, variant);
  endfunction

  virtual function void configure();
    super.configure();
    env.knobs.samples_min = 4;
    env.knobs.samples_max = 8;
    gen.project_pct = 100;
    gen.cols_max = 32;
  endfunction

  virtual task body();
    vd_job jobs[$];
    env.setup_ring(3);
    for (int j = 0; j < 4; j++) begin
      vd_job job;
      vd_inter_shape shape;
      job   = make_job(j != 2);
      shape = job.inter_shape();
      jobs.push_back(job);
      submit(job);
      if (variant == "dense_err") begin
        // one beat of two samples' vectors, and one whole vector
        for (int n = 0; n < 2; n++) begin
          longint unsigned beat;
          beat = job.dense_addr + longint'($urandom_range(job.samples - 1)) * shape.depth() +
              32 * $urandom_range(2 * shape.r0 - 1);
          env.mem.add_error_range(beat, beat + 32, 1, 0, n ? RESP_DECERR : RESP_SLVERR);
        end
        if (j == 1) env.mem.add_error_range(job.dense_addr, job.dense_addr + shape.depth(), 1, 0);
      end else if (variant == "write_err") begin
        // one interaction output beat of job 1 answered with an error
        if (j == 1) begin
          longint unsigned beat;
          beat = job.inter_addr + 32 * $urandom_range(job.samples * shape.sample_bytes() / 32 - 1);
          env.mem.add_error_range(beat, beat + 32, 0, 1);
        end
      end else if (j == 1 || j == 3) begin
        // one weight beat of jobs 1 and 3, with jobs 0 and 2 clean
        longint unsigned beat;
        beat = job.proj_addr + 32 * $urandom_range((shape.weight_bytes() - 1) / 32);
        env.mem.add_error_range(beat, beat + 32, 1, 0);
      end
    end
    env.doorbell();
    env.wait_done();
    check_all();
    if (variant == "dense_err") begin
      vd_log::check(env.sb.inter.dense_errors >= 2, $sformatf(
                    "only %0d samples saw a dense error", env.sb.inter.dense_errors));
    end else if (variant == "write_err") begin
      vd_log::check(jobs[1].write_err, "the interaction write error was never answered");
      vd_log::check(
          env.sb.inter.samples_checked == jobs[0].samples + jobs[2].samples + jobs[3].samples,
          "clean jobs beside the write error not checked");
    end else begin
      vd_log::check(env.sb.inter.weight_error_jobs == 2, $sformatf(
                    "%0d jobs saw a weight error, expected 2", env.sb.inter.weight_error_jobs));
    end
  endtask
endclass

// Abort while the tile works, then a clean interaction job
class vd_test_inter_abort extends vd_test_inter;
  function new(vd_env env);
    super.new(env, "abort");
  endfunction

  virtual function void configure();
    super.configure();
    env.knobs.samples_min = 12;
    env.knobs.samples_max = 12;
    env.knobs.features_min = 16;
    env.knobs.features_max = 24;
    env.knobs.beats_min = 4;
    env.knobs.beats_max = 8;
    env.knobs.len_max = 3;
    gen.project_pct = 100;
    gen.cols_min = 32;
    gen.cols_max = 64;

    // The run is as long as the tile's passes. A job not yet in flight at the abort runs after
    // it, so up to four jobs of 12 samples pass through the tile. At TILE_DIM = 8 the largest
    // sample takes 42 passes of 512 cycles, and the four jobs then need over a million cycles.
    begin
      int blocks;
      int passes;
      longint tile_cycles;
      blocks = (env.knobs.features_max + 1 + env.tile_dim - 1) / env.tile_dim;
      passes = blocks * (blocks + 1) / 2 +
          blocks * ((gen.cols_max + env.tile_dim - 1) / env.tile_dim);
      tile_cycles = 4 * env.knobs.samples_max * (passes * 64 * env.knobs.beats_max + 100);
      if (tile_cycles + 100_000 > env.max_cycles) env.max_cycles = tile_cycles + 100_000;
    end
  endfunction

  virtual task body();
    longint start;
    env.setup_ring(3);
    for (int j = 0; j < 3; j++) submit(make_job());
    env.doorbell();

    // abort after the first interaction write, with samples still in the tile
    start = env.cycle;
    while (env.sb.inter.first_write_cycle < 0 && env.cycle - start < 200_000)
      @(posedge env.vif.clk);
    vd_log::check(env.sb.inter.first_write_cycle >= 0, "no interaction write before the abort");
    env.wait_cycles($urandom_range(400, 0));
    abort_and_wait();

    enable();
    submit(make_job());
    env.doorbell();
    env.wait_done();
    check_all();
  endtask
endclass

// Reset in the middle of a tile pass, register accesses in the first cycle after it
class vd_test_inter_reset extends vd_test_inter;
  function new(vd_env env);
    super.new(env, "reset");
  endfunction

  virtual function void configure();
    super.configure();
    env.knobs.samples_min = 8;
    env.knobs.samples_max = 8;
    env.knobs.features_min = 16;
    env.knobs.features_max = 24;
    env.knobs.beats_min = 4;
    env.knobs.beats_max = 8;
    env.knobs.len_max = 3;
    gen.project_pct = 100;
    gen.cols_min = 32;
    gen.cols_max = 64;
  endfunction

  virtual task body();
    vd_lite_txn read_txn;
    vd_lite_txn write_txn;
    longint start;
    env.setup_ring(3);
    for (int j = 0; j < 2; j++) submit(make_job());
    env.doorbell();
    start = env.cycle;
    while (env.sb.inter.first_write_cycle < 0 && env.cycle - start < 200_000)
      @(posedge env.vif.clk);
    vd_log::check(env.sb.inter.first_write_cycle >= 0, "no interaction write before the reset");
    env.wait_cycles($urandom_range(300, 0));

    // reset now, with a read and a write waiting for the first cycle after it
    env.reset_left = 6;
    @(posedge env.vif.clk);
    read_txn  = env.lite.post(0, REG_CNT_SAMPLES, 0, 0, 1);
    write_txn = env.lite.post(1, REG_COAL_TIMER, 32'h0BAD_F00D, 4'hF, 1);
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
    vd_log::check_eq("CNT_SAMPLES read in the first cycle after reset", read_txn.rdata, 0);
    env.check_first_accept(read_txn, "CNT_SAMPLES read");
    env.check_first_accept(write_txn, "COAL_TIMER write");
    env.expect_reg(REG_COAL_TIMER, 32'h0BAD_F00D, '1, "COAL_TIMER written in the first cycle");
    env.expect_reg(REG_CNT_TILE_STALL, 0, '1, "CNT_TILE_STALL after reset");

    env.setup_ring(3);
    for (int j = 0; j < 2; j++) submit(make_job());
    env.doorbell();
    env.wait_done();
    check_all();
  endtask
endclass

// Each interaction descriptor rule broken once, with good interaction jobs in between
class vd_test_inter_bad_desc extends vd_test_inter;
  function new(vd_env env);
    super.new(env, "bad_desc");
  endfunction

  virtual function void configure();
    super.configure();
    env.knobs.samples_min = 1;
    env.knobs.samples_max = 2;
    env.knobs.features_max = 4;
    env.knobs.beats_min = 8;
    env.knobs.beats_max = 8;
  endfunction

  function string break_rule(vd_job job, int rule);
    case (rule)
      0: begin
        job.control[JC_PROJECT]  = 1;
        job.control[JC_INTERACT] = 0;
        return "projection without interaction";
      end
      1: begin
        job.features = 32;
        return "F + 1 of 33";
      end
      2: begin
        job.dense_addr += 32;
        return "dense vectors not 64-byte aligned";
      end
      3: begin
        job.inter_addr += 16;
        return "interaction output not 32-byte aligned";
      end
      4: begin
        job.inter_shift = 8'($urandom_range(255, 32));
        return "inter_shift above 31";
      end
      5: begin
        job.proj_cols = 0;
        return "zero projection columns";
      end
      6: begin
        job.proj_cols = 16'($urandom_range(1000, 257));
        return "more than 256 projection columns";
      end
      7: begin
        job.proj_addr += 8 * $urandom_range(7, 1);
        return "projection weights not 64-byte aligned";
      end
      default: begin
        // R0 of 8 allows 128 columns
        job.proj_cols = 129;
        return "weights over 64 KB";
      end
    endcase
  endfunction

  virtual task body();
    env.setup_ring(5);
    for (int rule = 0; rule < 9; rule++) begin
      vd_job job;
      string what;
      job = make_job(rule >= 5);
      if (rule == 1) begin
        // the feature map must still be legal with 32 features
        env.knobs.features_min = 32;
        env.knobs.features_max = 32;
        env.knobs.samples_min = 1;
        env.knobs.samples_max = 1;
        job = make_job(0);
        env.knobs.features_min = 1;
        env.knobs.features_max = 4;
        env.knobs.samples_max = 2;
      end
      what = break_rule(job, rule);
      vd_log::check(job.desc_bad(), $sformatf("rule %0d (%s) left a good descriptor", rule, what));
      submit(job);
      vd_log::info($sformatf("job %0d: %s", job.index, what));
      env.doorbell();
      submit(make_job(rule % 2));
      env.doorbell();
    end
    env.wait_done();
    check_all();
  endtask
endclass

// Dense vectors returning late and in bursts while retirement fills the feature banks
class vd_test_inter_dense_race extends vd_test_inter;
  function new(vd_env env);
    super.new(env, "dense_race");
  endfunction

  virtual function void configure();
    super.configure();
    env.knobs.samples_min = 24;
    env.knobs.samples_max = 40;
    env.knobs.features_min = 1;
    env.knobs.features_max = 3;
    env.knobs.beats_min = 1;
    env.knobs.beats_max = 8;
    env.knobs.len_min = 0;
    env.knobs.len_max = 2;
    env.knobs.empty_pct = 30;
    env.row.lat_min = 4;
    env.row.lat_max = 12;
    env.mem.r_lat_min = 6;
    env.mem.r_lat_max = 400;
    env.mem.r_gap_pct = 40;
    env.mem.r_interleave_pct = 60;
    env.mem.ar_stall_pct = 30;
    env.mem.w_stall_pct = 30;
    gen.project_pct = 30;
    gen.cols_max = 12;
  endfunction

  virtual task body();
    env.setup_ring(3);
    for (int j = 0; j < env.arg("JOBS", 4); j++) begin
      submit(make_job());
      env.doorbell();
    end
    env.wait_done();
    check_all();
  endtask
endclass

// Tile cycles per sample against the tile budget
class vd_test_inter_budget extends vd_test_inter;
  localparam int FEATURE_BANKS = 4;

  function new(vd_env env);
    super.new(env, "budget");
  endfunction

  virtual function void configure();
    super.configure();
    env.knobs.samples_min = env.arg("SAMPLES", 8);
    env.knobs.samples_max = env.arg("SAMPLES", 8);
    env.knobs.features_min = 31;
    env.knobs.features_max = 31;
    env.knobs.tables_min = 4;
    env.knobs.tables_max = 4;
    env.knobs.beats_min = 8;
    env.knobs.beats_max = 8;
    env.knobs.len_min = 1;
    env.knobs.len_max = 1;
    env.knobs.empty_pct = 0;
    env.knobs.oor_pct = 0;
    gen.cols_min = env.arg("COLS", 0);
    gen.cols_max = env.arg("COLS", 0);
    gen.diag = 1;
    env.max_cycles = 3_000_000;
  endfunction

  virtual task body();
    vd_job job;
    vd_inter_shape shape;
    int blocks;
    int passes;
    real budget;
    real measured;
    string name;
    env.setup_ring(3);
    job = make_job(gen.cols_max > 0);
    submit(job);
    env.doorbell();
    env.wait_done();
    check_all();

    // steady state from the first sample's last write to the last sample's
    shape  = job.inter_shape();
    blocks = (shape.rows() + env.tile_dim - 1) / env.tile_dim;
    passes = blocks * (blocks + 1) / 2;
    if (shape.project) passes += blocks * ((shape.cols + env.tile_dim - 1) / env.tile_dim);
    budget = real'(passes * shape.depth() + 100);
    measured = env.sb.inter.cycles_per_sample(job);
    name = $sformatf("tile_cycles_p%0d_td%0d", shape.project ? shape.cols : 0, env.tile_dim);
    $display("MEASURE %s %.1f budget %.0f", name, measured, budget);
    vd_log::check(measured > 0.0, $sformatf("%s: no steady-state samples measured", name));
    vd_log::check(measured <= budget * 1.1, $sformatf(
                  "%s: %.1f cycles per sample, budget %.0f", name, measured, budget));

    // Retirement brings a sample in far less than a pass time, so every sample after the first
    // four fills the feature banks and must be held for a while
    $display("MEASURE tile_stall_cycles_p%0d_td%0d %0d", shape.project ? shape.cols : 0,
             env.tile_dim, stall_count);
    vd_log::check(stall_count >= longint'(job.samples - FEATURE_BANKS) * passes * shape.depth() / 4,
                  $sformatf(
                  "CNT_TILE_STALL %0d in a tile-bound job of %0d samples of %0d passes",
                  stall_count,
                  job.samples,
                  passes
                  ));
  endtask
endclass

// Tile stall target with Zipf rows on 26 tables, Gram alone or with P = 16
class vd_test_inter_stall extends vd_test_inter;
  vd_zipf zipf;

  function new(vd_env env);
    super.new(env, "stall");
    zipf = new(1.05, 1 << 20);
  endfunction

  virtual function void configure();
    int pooling;
    int latency;
    super.configure();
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
    gen.cols_min = 16;
    gen.cols_max = 16;
    gen.diag = 0;
    gen.int32 = 0;
    gen.wide_scale_pct = 0;
  endfunction

  // Zipf rows, scattered over the table by an odd multiplier
  function void zipf_ids(vd_job job);
    for (int k = 0; k < job.bags(); k++) begin
      int f;
      f = k % job.features;
      for (int i = job.offsets[k]; i < job.offsets[k+1]; i++) begin
        longint unsigned rank;
        rank = zipf.rank() - 1;
        job.ids[i] = (rank * 64'h9E37_79B1 + longint'(f) * 64'h1_2345) & ((64'd1 << 20) - 1);
      end
    end
    foreach (job.tbl[t]) job.tbl[t].mask = 4'hF;
  endfunction

  virtual task body();
    vd_job jobs[$];
    int cols;
    real stall;
    real busy;
    string name;
    cols = env.arg("COLS", 0);
    env.setup_ring(3);
    for (int j = 0; j < 5; j++) begin
      jobs.push_back(make_job(cols > 0));
      zipf_ids(jobs[j]);
      submit(jobs[j]);
    end
    env.row.measure_lo = jobs[1].tbl[0].region;
    env.row.measure_hi = jobs[4].tbl[25].region + (64'd1 << 42);
    env.doorbell();
    env.wait_done();
    check_all();

    stall = real'(stall_count) / real'(busy_count);
    busy  = real'(env.row.window_beats) / real'(env.row.window_last - env.row.window_start + 1);
    name  = $sformatf("tile_stall_p%0d_pool%0d_td%0d", cols, env.knobs.len_min, env.tile_dim);
    $display("MEASURE %s %.4f", name, stall);
    $display("MEASURE row_busy_zipf_p%0d_pool%0d_td%0d %.4f", cols, env.knobs.len_min,
             env.tile_dim, busy);
    vd_log::check(busy_count > 0, "CNT_BUSY is zero");

    // The 8 x 8 tile only reports its figure, because the target is stated for the 16 x 16 tile
    if (env.tile_dim == 16) begin
      vd_log::check(stall < 0.02, $sformatf("%s %.4f not under the target 0.02", name, stall));
    end
  endtask
endclass

function vd_test make_inter_test(string name, vd_env env);
  vd_test_inter inter;
  vd_test_inter_two_proj two_proj;
  vd_test_inter_errors errors;
  vd_test_inter_abort abort_test;
  vd_test_inter_reset reset_test;
  vd_test_inter_bad_desc bad_desc;
  vd_test_inter_dense_race dense_race;
  vd_test_inter_budget budget;
  vd_test_inter_stall stall;
  case (name)
    "inter_gram", "inter_proj16", "inter_proj_odd", "inter_rows2", "inter_rows32",
        "inter_mixed_rows", "inter_bad_bags", "inter_random": begin
      inter = new(env, name.substr(6, name.len() - 1));
      return inter;
    end
    "inter_two_proj": begin
      two_proj = new(env);
      return two_proj;
    end
    "inter_dense_err", "inter_weight_err", "inter_write_err": begin
      errors = new(env, name.substr(6, name.len() - 1));
      return errors;
    end
    "inter_abort": begin
      abort_test = new(env);
      return abort_test;
    end
    "inter_reset": begin
      reset_test = new(env);
      return reset_test;
    end
    "inter_bad_desc": begin
      bad_desc = new(env);
      return bad_desc;
    end
    "inter_dense_race": begin
      dense_race = new(env);
      return dense_race;
    end
    "inter_budget": begin
      budget = new(env);
      return budget;
    end
    "inter_stall": begin
      stall = new(env);
      return stall;
    end
    default: return null;
  endcase
endfunction
