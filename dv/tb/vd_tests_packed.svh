// PACKED ID STREAMS
// Reads of a packed stream's beats as the specification places them. A good bag whose range
// starts inside the last beat read for the previous good bag with a nonempty range reads on from
// the next beat, and any other start reads its first beat again. Empty and bad bags leave the
// last beat in place.
class vd_packed_reads;
  static function bit bag_reads(vd_scoreboard sb, vd_job job, int k);
    if (!job.feature_table_ok(k % job.features) || job.packed_bounds(k) >= 0) return 0;
    return sb.bounds_state(job, k) == 1 && job.byte_offsets[k+1] != job.byte_offsets[k];
  endfunction

  static function void expect_reads(vd_scoreboard sb, vd_job job, ref int reads[longint unsigned]);
    longint last_read;
    last_read = -1;
    for (int k = 0; k < job.bags(); k++) begin
      longint unsigned first;
      longint unsigned last;
      if (!bag_reads(sb, job, k)) continue;
      first = (job.ids_addr + job.byte_offsets[k]) >> 5;
      last  = (job.ids_addr + job.byte_offsets[k+1] - 1) >> 5;
      for (longint unsigned block = first; block <= last; block++) begin
        if (block != first || longint'(first) != last_read)
          reads[block] = reads.exists(block) ? reads[block] + 1 : 1;
      end
      last_read = last;
    end
  endfunction

  // Every packed job of the run, which must have had no pair error, abort or reset
  static function void check(vd_env env);
    int reads[longint unsigned];
    bit blocks[longint unsigned];
    longint beats;
    longint expected_total;
    int reported;
    foreach (env.sb.jobs[j]) begin
      vd_job job = env.sb.jobs[j];
      if (!job.is_packed() || job.desc_bad() || !job.fetched) continue;
      expect_reads(env.sb, job, reads);
      for (longint unsigned block = job.ids_addr >> 5;
           block <= (job.ids_addr + job.id_stream.size()) >> 5; block++)
        blocks[block] = 1;
    end
    beats = 0;
    expected_total = 0;
    reported = 0;
    foreach (blocks[block]) begin
      int seen;
      int expected;
      seen = env.mem.read_count.exists(block * 16 + STREAM_IDS) ?
          env.mem.read_count[block*16+STREAM_IDS] : 0;
      expected = reads.exists(block) ? reads[block] : 0;
      beats += seen;
      expected_total += expected;
      vd_log::checks++;
      if (seen != expected && reported < 8) begin
        reported++;
        vd_log::error($sformatf(
                      "ID stream beat 0x%0h read %0d times, expected %0d", block << 5, seen, expected
                      ));
      end
    end
    vd_log::info($sformatf("packed ID stream beats read %0d, expected %0d", beats, expected_total));
  endfunction
endclass

// Tallies of the packed jobs' good bags, for the requirements of each case
class vd_packed_tally;
  int varints[MAX_VARINT+1];
  int tenth_one;
  int negative;
  int wraps;
  int good_bags;
  int single_bags;  // good bags of one ID
  int modes[4];
  int hashed[2];
  int weighted_items;
  int formats[4];
  int steps_back;
  int junk_ranges;

  function void add_job(vd_scoreboard sb, vd_job job);
    if (!job.is_packed() || !job.evaluated) return;
    for (int k = 0; k < job.bags(); k++) begin
      vd_packed_outcome outcome;
      vd_table table_desc;
      longint unsigned previous;
      if (job.byte_offsets[k+1] < job.byte_offsets[k]) steps_back++;
      if (job.bag_codes[k].code.size() != 0 && job.bag_codes[k].sizes.size() == 0) junk_ranges++;
      if (job.status_words[k][NUM_CAUSES-1:0] != 0) continue;
      table_desc = job.tbl[job.fmap_table[k%job.features]];
      outcome = job.decode_bag(k);
      good_bags++;
      single_bags += outcome.ids.size() == 1;
      modes[table_desc.mode]++;
      hashed[table_desc.hashed]++;
      formats[table_desc.format]++;
      if (table_desc.mode == MODE_WEIGHTED) weighted_items += outcome.ids.size();
      previous = 0;
      foreach (outcome.ids[j]) begin
        longint unsigned delta;
        delta = outcome.ids[j] - previous;
        varints[outcome.sizes[j]]++;
        if (outcome.sizes[j] == MAX_VARINT && delta[63] != delta[62]) tenth_one++;
        if (delta[63]) negative++;
        if (delta[63] ? outcome.ids[j] > previous : outcome.ids[j] < previous) wraps++;
        previous = outcome.ids[j];
      end
    end
  endfunction

  function void add_all(vd_scoreboard sb);
    foreach (sb.jobs[j]) add_job(sb, sb.jobs[j]);
  endfunction

  function string describe();
    string text;
    text = $sformatf("good packed bags %0d (%0d of one ID), varints by length", good_bags,
                     single_bags);
    for (int n = 1; n <= MAX_VARINT; n++) text = {text, $sformatf(" %0d", varints[n])};
    return {
      text,
      $sformatf(
          ", tenth byte 0x01 %0d, negative deltas %0d, wraps %0d, steps back %0d, junk ranges %0d",
          tenth_one,
          negative,
          wraps,
          steps_back,
          junk_ranges
      )
    };
  endfunction
endclass

// Packed jobs of a named mix, every bag checked against the model
class vd_test_packed extends vd_test;
  string variant;
  bit reads_checked = 1;

  function new(vd_env env, string variant);
    super.new(env);
    this.variant = variant;
  endfunction

  virtual function void configure();
    vd_knobs k = env.knobs;
    k.packed_pct = 100;
    case (variant)
      "modes": begin
        k.hashed_pct = 50;
        k.oor_pct = 25;
        k.overlong_pct = 20;
        k.samples_max = 4;
        k.features_min = 4;
        k.features_max = 8;
        k.tables_min = 4;
        k.tables_max = 6;
      end
      "formats": begin
        k.fmt_mask = 15;
        k.frac_max = MAX_FRAC;
        k.elems_pct = 20;
        k.header_mask = 6'h3F;
        k.features_min = 4;
        k.features_max = 8;
        k.tables_min = 4;
        k.tables_max = 8;
        k.overlong_pct = 20;
      end
      "cache_keep": begin
        k.cache_mask_pct = 100;
        k.reuse_tables_pct = 100;
        k.hot_pct = 70;
        k.hot_count = 4;
        k.samples_min = 4;
        k.samples_max = 8;
      end
      "lengths": begin
        k.hashed_pct = 50;
        k.varint_lengths = 11'h7FE;
        k.wide_delta_pct = 10;
        k.repeat_pct = 20;
        k.oor_pct = 20;
        k.policy_mask = 1 << POLICY_ZERO | 1 << POLICY_CLAMP;
        k.samples_min = 2;
        k.samples_max = 6;
        k.len_max = 40;
      end
      "ten_byte_runs": begin
        k.varint_lengths = 1 << MAX_VARINT;
        k.hashed_pct = 100;
        k.wide_delta_pct = 50;
        k.samples_min = 24;
        k.samples_max = 32;
        k.features_min = 8;
        k.features_max = 8;
        k.len_min = 1;
        k.len_max = 1;
        k.empty_pct = 0;
        k.repeat_pct = 0;
      end
      "ranges": begin
        k.range_back_pct = 15;
        k.range_gap_pct = 60;
        k.bad_table_pct = 10;
        k.bad_table_num_pct = 5;
        k.malformed_pm = 60;
        k.empty_pct = 20;
        k.overlong_pct = 20;
        k.samples_min = 4;
        k.samples_max = 8;
      end
      "raw_mix": k.packed_pct = 0;
      default: ;
    endcase
  endfunction

  virtual task body();
    vd_packed_tally tally = new();
    int jobs;
    jobs = env.arg("JOBS", variant inside {"cache_keep", "formats", "ranges", "lengths"} ? 8 : 4);
    env.setup_ring(3);
    for (int j = 0; j < jobs; j++) begin
      vd_job job;
      job = env.make_job();

      // Raw and packed jobs alternate, so each follows the other
      if (variant == "raw_mix" && j % 2 == 1) job.pack_ids();
      env.submit(job);
      vd_log::info(job.describe());
      env.doorbell();
    end
    env.wait_done();
    env.final_checks();
    if (reads_checked) vd_packed_reads::check(env);
    tally.add_all(env.sb);
    vd_log::info(tally.describe());
    require(tally);
  endtask

  // What each mix is for must have happened in good bags
  function void require(vd_packed_tally tally);
    vd_log::check(tally.good_bags != 0, "no good packed bag");
    case (variant)
      "modes": begin
        foreach (tally.modes[m])
          vd_log::check(tally.modes[m] != 0, $sformatf("no good packed bag of mode %0d", m));
        vd_log::check(tally.hashed[0] != 0 && tally.hashed[1] != 0,
                      "no good packed bag of a hashed or of a direct table");
        vd_log::check(tally.weighted_items != 0, "no weighted item in a good packed bag");
      end
      "formats": begin
        foreach (tally.formats[f])
          vd_log::check(tally.formats[f] != 0, $sformatf("no good packed bag of format %0d", f));
      end
      "lengths": begin
        for (int n = 1; n <= MAX_VARINT; n++)
          vd_log::check(tally.varints[n] != 0, $sformatf("no varint of %0d bytes", n));
        vd_log::check(tally.tenth_one != 0, "no tenth byte of 0x01");
        vd_log::check(tally.negative != 0, "no negative delta");
        vd_log::check(tally.wraps != 0, "no ID sum that wraps");
      end
      "ten_byte_runs": begin
        vd_log::check(tally.single_bags >= 100, $sformatf(
                      "%0d good bags of one ID", tally.single_bags));
        for (int n = 1; n < MAX_VARINT; n++)
          vd_log::check(tally.varints[n] == 0, $sformatf("a varint of %0d bytes", n));
        vd_log::check(tally.tenth_one != 0, "no tenth byte of 0x01");
      end
      "ranges": begin
        vd_log::check(tally.steps_back != 0, "no range that steps back");
        vd_log::check(tally.junk_ranges != 0, "no junk range");
      end
      "raw_mix": begin
        int raw;
        raw = 0;
        foreach (env.sb.jobs[j]) raw += !env.sb.jobs[j].is_packed();
        vd_log::check(raw >= 2 && env.sb.jobs.size() - raw >= 2, "raw and packed jobs not mixed");
      end
      default: ;
    endcase
  endfunction
endclass

// ID stream bytes read per ID over a set of jobs
function real id_bytes_per_id(vd_job jobs[$], longint beats);
  longint items;
  items = 0;
  foreach (jobs[j]) items += jobs[j].offsets[jobs[j].bags()] - jobs[j].offsets[0];
  return items == 0 ? 0.0 : 32.0 * real'(beats) / real'(items);
endfunction

// Row port bandwidth over jobs 2 to 5 of the performance workload with packed IDs
class vd_test_packed_bandwidth extends vd_test_bandwidth;
  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    env.knobs.packed_pct = 100;
  endfunction

  virtual task body();
    vd_job jobs[$];
    real busy;
    real target;
    real ceiling;
    int pooling;
    longint beats;
    string name;
    pooling = env.knobs.len_min;
    env.setup_ring(3);
    for (int j = 0; j < 5; j++) begin
      jobs.push_back(env.make_job());
      env.submit(jobs[j]);
    end
    env.row.measure_lo = jobs[1].tbl[0].region;
    env.row.measure_hi = jobs[4].tbl[25].region + (64'd1 << 42);
    beats = env.mem.stream_beats[STREAM_IDS];
    env.doorbell();
    env.wait_done();
    beats = env.mem.stream_beats[STREAM_IDS] - beats;
    busy = real'(env.row.window_beats) / real'(env.row.window_last - env.row.window_start + 1);
    target = (env.arg("LAT", 192) >= 400) ? 0.80 : 0.88;
    name = $sformatf("packed_p%0d_l%0d", pooling, env.arg("LAT", 192));
    $display("MEASURE row_busy_%s %.4f", name, busy);
    $display("MEASURE id_bytes_per_id_%s %.3f", name, id_bytes_per_id(jobs, beats));
    ceiling = real'(pooling) / real'(pooling + 1);
    vd_log::check(busy <= ceiling + 0.005, $sformatf(
                  "%s %.4f above the port bound %.4f", name, busy, ceiling));
    if (env.num_reads == 256 && env.num_slots == 64) begin
      vd_log::check(busy >= target, $sformatf("%s %.4f below the target %.2f", name, busy, target));
    end else vd_log::check(busy > 0.0, $sformatf("%s: no row beats in the window", name));
    env.final_checks();
    vd_packed_reads::check(env);
  endtask
endclass

// Packed jobs of 3-byte or 10-byte varints against the same workload with raw IDs, on 64-byte
// rows. Five raw jobs run first and five packed jobs after them, each set measured over its
// jobs 2 to 5.
class vd_test_packed_rate extends vd_test_bandwidth;
  int length;

  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    length = env.arg("VARINT", 3);
    env.knobs.beats_min = 1;
    env.knobs.beats_max = 1;

    // 10-byte varints need IDs of 64 bits, so their tables are hashed
    if (length == MAX_VARINT) env.knobs.hashed_pct = 100;
    env.knobs.varint_lengths = 1 << length;
    env.max_cycles = 4_000_000;
  endfunction

  // Busy share and ID bytes per ID of five jobs, over their jobs 2 to 5
  task run_set(bit packed_ids, output real busy, output real bytes);
    vd_job jobs[$];
    longint beats;
    env.knobs.packed_pct = packed_ids ? 100 : 0;
    for (int j = 0; j < 5; j++) begin
      jobs.push_back(env.make_job());
      env.submit(jobs[j]);
    end
    env.row.window_start = -1;
    env.row.window_last = -1;
    env.row.window_beats = 0;
    env.row.measure_lo = jobs[1].tbl[0].region;
    env.row.measure_hi = jobs[4].tbl[25].region + (64'd1 << 42);
    beats = env.mem.stream_beats[STREAM_IDS];
    env.doorbell();
    env.wait_done();
    busy = real'(env.row.window_beats) / real'(env.row.window_last - env.row.window_start + 1);
    bytes = id_bytes_per_id(jobs, env.mem.stream_beats[STREAM_IDS] - beats);
  endtask

  virtual task body();
    real raw_busy;
    real packed_busy;
    real raw_bytes;
    real packed_bytes;
    string name;
    env.setup_ring(4);
    run_set(0, raw_busy, raw_bytes);
    run_set(1, packed_busy, packed_bytes);
    name = $sformatf("v%0d_p%0d_l%0d", length, env.knobs.len_min, env.arg("LAT", 192));
    $display("MEASURE row_busy_raw_%s %.4f", name, raw_busy);
    $display("MEASURE row_busy_packed_%s %.4f", name, packed_busy);
    $display("MEASURE id_bytes_per_id_raw_%s %.3f", name, raw_bytes);
    $display("MEASURE id_bytes_per_id_packed_%s %.3f", name, packed_bytes);
    vd_log::check(raw_busy > 0.0 && packed_busy > 0.0, "no row beats in a window");
    vd_log::check(packed_busy >= raw_busy - 0.01, $sformatf(
                  "packed %.4f more than one percentage point below raw %.4f", packed_busy,
                  raw_busy));
    env.final_checks();
    vd_packed_reads::check(env);
  endtask
endclass

function vd_test make_packed_test(string name, vd_env env);
  vd_test_packed packed_test;
  vd_test_packed_bandwidth bandwidth;
  vd_test_packed_rate rate;
  vd_test_inter inter;
  case (name)
    "packed_modes", "packed_formats", "packed_cache_keep", "packed_lengths",
        "packed_ten_byte_runs", "packed_ranges", "packed_raw_mix": begin
      packed_test = new(env, name.substr(7, name.len() - 1));
      return packed_test;
    end
    "packed_bandwidth": begin
      bandwidth = new(env);
      return bandwidth;
    end
    "packed_rate": begin
      rate = new(env);
      return rate;
    end
    "packed_inter": begin
      inter = new(env, "random");
      env.knobs.packed_pct = 100;
      return inter;
    end
    default: return null;
  endcase
endfunction
