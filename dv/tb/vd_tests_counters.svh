// COUNTER WRAP
// Counters preloaded to 2^32 - 1 through the backdoor, then traffic with an event of each kind.
// Every check of the counters runs on the count since the preload, and each counter must have
// passed 2^32.
class vd_test_counter_wrap extends vd_test_inter;
  string mix;
  bit [11:0] required[$];

  function new(vd_env env, string mix);
    super.new(env, {"wrap_", mix});
    this.mix = mix;
  endfunction

  virtual function void configure();
    super.configure();
    env.row.lat_min = 20;
    env.row.lat_max = 80;
    if (mix == "bags") begin
      env.knobs.samples_min = 5;
      env.knobs.samples_max = 6;
      env.knobs.features_min = 4;
      env.knobs.features_max = 6;
      env.knobs.tables_min = 3;
      env.knobs.tables_max = 4;
      env.knobs.beats_min = 1;
      env.knobs.beats_max = 2;
      env.knobs.len_min = 2;
      env.knobs.len_max = 10;
      env.knobs.empty_pct = 0;
      env.knobs.malformed_pm = 150;
      env.knobs.bad_table_pct = 20;
      env.knobs.oor_pct = 30;
      env.knobs.hashed_pct = 30;
      env.knobs.policy_mask = 1 << POLICY_ERROR;
      env.knobs.hot_pct = 40;
      env.knobs.hot_count = 2;
      env.knobs.cache_mask_pct = 100;
      env.wdog_target = 1500;
      env.check_merges = 0;
    end else begin
      env.knobs.samples_min = mix == "sat" ? 2 : 6;
      env.knobs.samples_max = mix == "sat" ? 2 : 6;
      env.knobs.features_min = 10;
      env.knobs.features_max = 12;
      env.knobs.beats_min = 4;
      env.knobs.beats_max = 4;
      env.knobs.len_min = 1;
      env.knobs.len_max = 3;
      env.knobs.oor_pct = 0;
      gen.project_pct = 100;
      gen.cols_min = 48;
      gen.cols_max = 64;
      gen.int32 = 0;
      check_sample_count = 1;
      env.max_cycles = 1_000_000;
    end
  endfunction

  // Rows that the good bags of a job read
  function void job_rows(vd_job job, ref longint unsigned rows[$],
                         ref int row_beats[longint unsigned]);
    for (int k = 0; k < job.bags(); k++) begin
      int f;
      int table_number;
      vd_table table_desc;
      f = k % job.features;
      table_number = job.fmap_table[f];
      if (table_number >= job.tables) continue;
      table_desc = job.tbl[table_number];
      if (!job.feature_table_ok(f)) continue;
      if (job.offsets[k+1] < job.offsets[k] || job.offsets[k+1] > job.num_ids) continue;
      if (job.offsets[k+1] - job.offsets[k] > MAX_BAG) continue;
      for (int i = job.offsets[k]; i < job.offsets[k+1]; i++) begin
        longint unsigned address;
        if (vd_scoreboard::resolve_row(
                table_desc, job.ids[i], address
            ) && !row_beats.exists(
                address
            )) begin
          row_beats[address] = table_desc.beats;
          rows.push_back(address);
        end
      end
    end
  endfunction

  // An ID beat of the first good bag answered with an error
  function void fetch_error(vd_job job);
    for (int k = 0; k < job.bags(); k++) begin
      int table_number;
      table_number = job.fmap_table[k%job.features];
      if (job.offsets[k+1] <= job.offsets[k] || job.offsets[k+1] > job.num_ids) continue;
      if (job.offsets[k+1] - job.offsets[k] > MAX_BAG || table_number >= job.tables) continue;
      if (!job.feature_table_ok(k % job.features)) continue;
      env.mem.add_error_range((job.ids_addr + 8 * job.offsets[k]) & ~64'h1F,
                              ((job.ids_addr + 8 * job.offsets[k]) & ~64'h1F) + 32, 1, 0);
      return;
    end
    vd_log::error($sformatf("job %0d has no good bag for the ID error", job.index));
  endfunction

  // The table of feature 0 at the largest scale saturates most lanes, and its IDs out of range
  // read the zero row, so its bags stay good
  static function void saturate(vd_job job);
    int table_number;
    table_number = job.fmap_table[0];
    if (table_number >= job.tables) return;
    job.tbl[table_number].mult   = INT_MAX;
    job.tbl[table_number].shift  = 0;
    job.tbl[table_number].policy = POLICY_ZERO;
  endfunction

  task bags_phase();
    vd_job jobs[$];
    longint unsigned rows[$];
    int row_beats[longint unsigned];
    for (int j = 0; j < 3; j++) begin
      jobs.push_back(env.make_job());
      saturate(jobs[j]);
    end

    // the last feature of the first job names a table beyond the job's tables
    jobs[0].fmap_table[jobs[0].features-1] = 8'(jobs[0].tables + 1);
    fetch_error(jobs[0]);
    job_rows(jobs[1], rows, row_beats);
    rows.shuffle();
    vd_log::check(rows.size() >= 4, "too few rows for the row errors and timeouts");
    for (int b = 0; b < row_beats[rows[0]]; b++) env.row.poison[rows[0]+64*b] = RESP_SLVERR;
    env.row.poison[rows[1]] = RESP_DECERR;
    env.row.slow[rows[2]]   = 6000;
    env.row.slow[rows[3]]   = 6000;
    env.mem.add_error_range(jobs[2].record_addr, jobs[2].record_addr + 32, 0, 1);
    foreach (jobs[j]) env.submit(jobs[j]);

    // a broken descriptor and a descriptor read that fails
    begin
      vd_job job;
      job = env.make_job();
      void'(job.break_rule(2));
      env.submit(job);
      job = env.make_job();
      env.submit(job);
      env.mem.add_error_range(env.sb.slot_address(job.index), env.sb.slot_address(job.index) + 128,
                              1, 0);
    end
    env.doorbell();
    env.wait_done();
    env.final_checks();
  endtask

  task inter_phase(int count);
    for (int j = 0; j < count; j++) begin
      vd_job job;
      job = make_job(1, j);

      // The largest scale puts most Gram values outside INT8
      job.inter_mult = 32'h7FFF_FFFF;
      job.inter_shift = 0;
      saturate(job);
      submit(job);
    end
    env.doorbell();
    env.wait_done();
    check_all();
  endtask

  // A write error leaves the other counters inexact, so it comes after their checks
  task write_error_phase();
    vd_job job;
    job = env.make_job();
    env.mem.add_error_range(job.emb_addr, job.emb_addr + longint'(job.samples) * job.stride, 0, 1);
    env.submit(job);
    env.doorbell();
    env.wait_done();
    env.check_jobs();
    env.expect_reg(REG_ERR_WRITE, env.sb.write_err_jobs, '1, "ERR_WRITE");
    env.expect_reg(REG_CNT_JOBS, env.sb.jobs_recorded, '1, "CNT_JOBS");
  endtask

  virtual task body();
    bit [11:0] registers[$];
    env.preload_counters(32'hFFFF_FFFF);
    env.setup_ring(3);
    env.counter_registers(registers);

    // The saturation counters have a case of their own
    case (mix)
      "bags": begin
        bags_phase();
        foreach (registers[r]) begin
          if (registers[r] inside {REG_CNT_TILE_STALL, REG_CNT_SAMPLES, REG_ERR_SAT,
                                   REG_ERR_INTER_SAT, REG_ERR_WRITE, REG_CNT_CACHE_EVICT}) begin
            continue;
          end
          if (env.cache_kb == 0 && registers[r] inside {[REG_CNT_CACHE_HIT : REG_CNT_CACHE_FLUSH]})
            continue;

          // Port 1's counters count only in runs that place rows there
          if (registers[r] inside {REG_CNT_ROW1_AR, REG_CNT_ROW1_BEATS} && env.row1.ar_count == 0)
            continue;
          if (registers[r] == REG_CNT_ROW1_HOLD && env.row1.hold_count == 0) continue;
          required.push_back(registers[r]);
        end
      end
      "inter": begin
        inter_phase(2);
        required = '{REG_CNT_BUSY, REG_CNT_TILE_STALL, REG_CNT_SAMPLES};
      end
      default: begin
        inter_phase(1);
        required = '{REG_ERR_SAT, REG_ERR_INTER_SAT};
      end
    endcase
    if (mix != "sat") begin
      write_error_phase();
      required.push_back(REG_ERR_WRITE);
    end
    foreach (required[r]) env.expect_wrapped(required[r]);
  endtask
endclass

// READ AND WRITE IN ONE CYCLE
// A register read accepted in the same cycle as the later of a write's AW and W samples while the
// write lands and returns the old value, and one accepted a cycle later returns the new value.
// The read's AR is placed from two cycles before to three cycles after the write's.
class vd_test_read_write_race extends vd_test;
  int seen[int];  // offset of the AR handshake from the write's later handshake

  function new(vd_env env);
    super.new(env);
  endfunction

  // One write and one read posted in the same cycle, with chosen channel delays
  task race(bit [11:0] address, bit [31:0] data, bit [31:0] old_value, bit [31:0] new_value,
            bit [31:0] mask, int aw_delay, int w_delay, int ar_delay, string what);
    vd_lite_txn write;
    vd_lite_txn read;
    int offset;
    bit [31:0] expected;
    write = env.lite.post(1, address, data, 4'hF, 1);
    write.aw_delay = aw_delay;
    write.w_delay = w_delay;
    read = env.lite.post(0, address, 0, 0, 1);
    read.aw_delay = ar_delay;
    while (!write.done || !read.done) @(posedge env.vif.clk);
    offset = int'(read.accept_cycle - write.accept_cycle);
    if (seen.exists(offset)) seen[offset]++;
    else seen[offset] = 1;
    expected = offset <= 0 ? old_value : new_value;
    vd_log::check((read.rdata & mask) == (expected & mask), $sformatf(
                  "%s: read accepted %0d cycles after the write's AW and W returns 0x%08h, expected the %s value 0x%08h",
                  what,
                  offset,
                  read.rdata,
                  offset <= 0 ? "old" : "new",
                  expected
                  ));
  endtask

  virtual task body();
    bit [31:0] value;
    bit [31:0] next;
    value = 0;
    for (int round = 0; round < 48; round++) begin
      int aw_delay;
      int w_delay;
      int ar_delay;
      aw_delay = $urandom_range(2);
      w_delay  = $urandom_range(2);
      ar_delay = (aw_delay > w_delay ? aw_delay : w_delay) + round % 6 - 2;
      if (ar_delay < 0) ar_delay = 0;
      next = $urandom;
      race(REG_COAL_TIMER, next, value, next, '1, aw_delay, w_delay, ar_delay, "COAL_TIMER");
      value = next;
    end
    env.write_reg(REG_COAL_TIMER, 0);

    // a W1C bit: ABORT_DONE from an abort with no job in flight
    for (int round = 0; round < 6; round++) begin
      env.write_reg(REG_CONTROL, 1 << CONTROL_ABORT);
      env.wait_cycles(20);
      env.sb.note_abort();
      race(REG_INT_STATUS, 1 << INT_ABORT_DONE, 1 << INT_ABORT_DONE, 0, 1 << INT_ABORT_DONE,
           round % 2, 1 - round % 2, round % 3, "INT_STATUS.ABORT_DONE");
    end

    foreach (seen[offset])
      vd_log::info($sformatf("AR %0d cycles after the write: %0d reads", offset, seen[offset]));
    vd_log::check(seen.exists(0) && seen.exists(1),
                  "no read accepted in the write's cycle and the next");
    vd_cover_hits::require("vd_regs_sva.c_read_and_write");
    vd_cover_hits::require("vd_regs_sva.c_read_after_write");
    env.final_checks();
  endtask
endclass

// ERR_BAD_IDS
// Packed jobs whose bags get BAD_IDS in validation (ranges of n - 1 and 10n + 1 bytes) and in
// decoding (a tenth byte of 0x02, a byte left over), some on bad tables or beside a failed
// weight beat. ERR_BAD_IDS must equal the model's count of BAD_IDS bags, read from the model's
// outcomes and not from the status words, before and after CLR_COUNTERS.
class vd_test_counter_bad_ids extends vd_test;
  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.knobs.samples_min = 3;
    env.knobs.samples_max = 4;
    env.knobs.features_min = 4;
    env.knobs.features_max = 6;
    env.knobs.len_min = 1;
    env.knobs.len_max = 8;
    env.knobs.empty_pct = 0;
    env.knobs.hashed_pct = 100;
    env.knobs.oor_pct = 0;
    env.knobs.bad_table_num_pct = 15;
    env.knobs.packed_pct = 100;
    env.knobs.overlong_pct = 20;
    env.row.lat_min = 20;
    env.row.lat_max = 80;
  endfunction

  function vd_job spoiled_job();
    vd_job job;
    longint unsigned block;
    job = env.make_job();
    for (int k = 0; k < job.bags(); k++) begin
      byte code[$];
      int count;
      if (job.bag_codes[k].back != 0 || (k > 0 && job.bag_codes[k-1].back != 0)) continue;
      count = job.offsets[k+1] - job.offsets[k];
      case (k % 5)
        0: repeat (count - 1) code.push_back(8'h00);
        1: repeat (MAX_VARINT * count + 1) code.push_back(8'h00);
        2: begin
          repeat (MAX_VARINT - 1) code.push_back(8'h81);
          code.push_back(8'h02);
          repeat (count - 1) code.push_back(8'h00);
        end
        3: repeat (count + 1) code.push_back(8'h01);
        default: continue;
      endcase
      job.set_bag_code(k, code);
    end
    block = (job.weights_addr + job.offsets[$urandom_range(job.bags() - 1)]) & ~64'h1F;
    env.mem.add_error_range(block, block + 32, 1, 0);
    return job;
  endfunction

  // BAD_IDS bags of the model, in validation and in decoding
  function void model_count(vd_job jobs[$], output int in_validation, output int in_decoding);
    in_validation = 0;
    in_decoding = 0;
    foreach (jobs[j]) begin
      for (int k = 0; k < jobs[j].bags(); k++) begin
        vd_bag_result expected;
        expected = env.sb.evaluate_bag(jobs[j], k, 1);
        vd_log::check(!expected.may[CAUSE_BAD_IDS], $sformatf(
                      "job %0d bag %0d: BAD_IDS uncertain in the model", jobs[j].index, k));
        if (!expected.must[CAUSE_BAD_IDS]) continue;
        if (jobs[j].packed_bounds(k) == CAUSE_BAD_IDS) in_validation++;
        else in_decoding++;
      end
    end
  endfunction

  task phase(int count, string when, bit full);
    vd_job jobs[$];
    int in_validation;
    int in_decoding;
    for (int j = 0; j < count; j++) begin
      jobs.push_back(spoiled_job());
      env.submit(jobs[j]);
    end
    env.doorbell();
    env.wait_done();
    if (full) env.final_checks();
    else env.check_jobs();
    model_count(jobs, in_validation, in_decoding);
    vd_log::info($sformatf("%s: %0d BAD_IDS bags in validation, %0d in decoding", when,
                           in_validation, in_decoding));
    vd_log::check(in_validation != 0 && in_decoding != 0, $sformatf(
                  "%s: BAD_IDS bags of one kind only", when));
    env.expect_reg(REG_ERR_BAD_IDS, in_validation + in_decoding, '1, {"ERR_BAD_IDS ", when});
  endtask

  virtual task body();
    env.setup_ring(3);
    phase(3, "from reset", 1);
    env.write_reg(REG_CONTROL, (1 << CONTROL_ENABLE) | (1 << CONTROL_CLR_COUNTERS));
    env.expect_reg(REG_ERR_BAD_IDS, 0, '1, "ERR_BAD_IDS after CLR_COUNTERS");
    phase(2, "after CLR_COUNTERS", 0);
  endtask
endclass

function vd_test make_counter_test(string name, vd_env env);
  vd_test_counter_wrap counter_wrap;
  vd_test_read_write_race read_write_race;
  vd_test_counter_bad_ids bad_ids;
  case (name)
    "counter_bad_ids": begin
      bad_ids = new(env);
      return bad_ids;
    end
    "read_write_race": begin
      read_write_race = new(env);
      return read_write_race;
    end
    "counter_wrap_bags", "counter_wrap_inter", "counter_wrap_sat": begin
      counter_wrap = new(env, name.substr(13, name.len() - 1));
      return counter_wrap;
    end
    default: return null;
  endcase
endfunction
