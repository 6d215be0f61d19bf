// ROW FORMATS
// Cases of the INT4 and row-wise formats, the element count Df and the dequantization clamps.
// Every bag is checked against the reference model by the final checks.
class vd_test_format extends vd_test;
  string variant;

  function new(vd_env env, string variant);
    super.new(env);
    this.variant = variant;
  endfunction

  virtual function void configure();
    vd_knobs k = env.knobs;
    k.samples_min = 2;
    k.samples_max = 3;
    k.len_min = 0;
    k.len_max = 8;
    k.oor_pct = 15;
    k.fmt_mask = 15;
    k.header_mask = (1 << NUM_HDR_CLASSES) - 1;
    env.row.lat_min = 20;
    env.row.lat_max = 60;
    case (variant)
      "format_mixed": begin
        k.samples_min = 4;
        k.samples_max = 4;
        k.hot_pct = 60;
        k.hot_count = 2;
        k.oor_pct = 0;
      end
      "format_headers": begin
        k.samples_min = 4;
        k.samples_max = 5;
        k.len_min = 1;
        k.hot_pct = 50;
        k.hot_count = 4;
        k.nonfinite_pm = 20;
      end
      "format_clamp": begin
        k.samples_min = 4;
        k.samples_max = 4;
        k.len_min = 1;
        k.len_max = 4;
        k.oor_pct = 0;
        k.empty_pct = 0;
      end
      "format_cache": begin
        k.fmt_mask = 1 << FMT_INT4 | 1 << FMT_INT8_RW | 1 << FMT_INT4_RW;
        k.beats_max = 4;
        k.features_min = 4;
        k.features_max = 8;
        k.tables_min = 2;
        k.tables_max = 4;
        k.hashed_pct = 100;
        k.hot_pct = 60;
        k.hot_count = 3;
        k.elems_pct = 30;
        k.nonfinite_pm = 30;
        k.mask_mode = MASKS_FULL;
        k.reuse_tables_pct = 100;
        k.keep_pct = 100;
      end
      default: ;
    endcase
  endfunction

  // TABLES
  function vd_table format_table(int format, int beats, int mode, bit hashed, int policy,
                                 int frac = -1);
    vd_table table_desc = new();
    table_desc.beats = 4'(beats);
    table_desc.mode = 2'(mode);
    table_desc.policy = 2'(policy);
    table_desc.rows_kind = hashed ? 1 : 0;
    table_desc.hashed_pct = hashed ? 100 : 0;
    table_desc.region = env.alloc.table_region();
    table_desc.post_randomize();
    table_desc.format = 2'(format);
    table_desc.frac = 5'(frac >= 0 ? frac : $urandom_range(env.knobs.frac_max, env.knobs.frac_min));
    if (table_desc.rowwise() && table_desc.shift + table_desc.frac <= 31)
      table_desc.shift += table_desc.frac;
    table_desc.nonfinite_pm = env.knobs.nonfinite_pm;
    table_desc.header_mask = env.knobs.header_mask;
    return table_desc;
  endfunction

  // A table reading the same rows as another, in its own format and mode
  function vd_table alias_table(vd_table from, int format, int mode);
    vd_table table_desc = new from;
    table_desc.format = 2'(format);
    table_desc.mode = 2'(mode);
    table_desc.frac = 5'($urandom_range(12, 0));
    table_desc.mult = int'($urandom_range(32'h7FFF_FFFF, 32'h0010_0000)) / 64;
    table_desc.shift = 8'($urandom_range(8, 0) + (format[1] ? table_desc.frac : 0));
    return table_desc;
  endfunction

  // Feature f reads table f mod T
  function void use_tables(vd_table tables[$], int features);
    env.knobs.shared_tables = tables;
    env.knobs.one_table_per_feature = 1;
    env.knobs.tables_min = tables.size();
    env.knobs.tables_max = tables.size();
    env.knobs.features_min = features;
    env.knobs.features_max = features;
  endfunction

  // Place the features one after another once their beats have changed
  function void relayout(vd_job job);
    int position = 0;
    foreach (job.fmap_beats[f]) begin
      job.fmap_offset[f] = position;
      position += 64 * job.fmap_beats[f];
    end
    job.stride = position;
    job.emb_addr = env.alloc.take(longint'(job.samples) * job.stride + 64, 64);
  endfunction

  // Rows read by the bags that pass validation, with the bags that want each
  function void wanted_rows(vd_job job, ref int wanted[longint unsigned]);
    for (int k = 0; k < job.bags(); k++) begin
      int f;
      bit seen[longint unsigned];
      f = k % job.features;
      if (!job.feature_table_ok(f)) continue;
      if (job.offsets[k+1] < job.offsets[k] || job.offsets[k+1] > job.num_ids) continue;
      for (int i = job.offsets[k]; i < job.offsets[k+1]; i++) begin
        longint unsigned address;
        if (!vd_scoreboard::resolve_row(job.tbl[job.fmap_table[f]], job.ids[i], address)) continue;
        if (seen.exists(address)) continue;
        seen[address] = 1;
        wanted[address] = wanted.exists(address) ? wanted[address] + 1 : 1;
      end
    end
  endfunction

  task run_one(vd_job job);
    env.submit(job);
    env.doorbell();
  endtask

  task finish_jobs();
    env.wait_done();
    env.final_checks();
    vd_log::info($sformatf("ROW_QPARAM bags %0d, clamped terms %0d to %0d",
                           env.sb.cause_count[CAUSE_ROW_QPARAM], env.sb.clamps_min,
                           env.sb.clamps_max));
  endtask

  // EVERY FORMAT WITH EVERY MODE, INDEX AND POLICY
  // A job of direct tables, then one of hashed tables, each with every format, mode and policy.
  // Row sizes take every legal R of each format.
  task modes_body();
    env.knobs.oor_pct = 20;
    env.setup_ring(3);
    for (int hashed = 0; hashed < 2; hashed++) begin
      vd_table tables[$];
      for (int format = 0; format < 4; format++) begin
        for (int mode = 0; mode < 4; mode++) begin
          for (int policy = 0; policy < 3; policy++) begin
            int beats;
            beats = 1 + (3 * mode + policy + hashed) % (format[0] ? MAX_INT4_BEATS : 8);
            tables.push_back(format_table(format, beats, mode, hashed, policy));
          end
        end
      end
      use_tables(tables, tables.size());
      run_one(env.make_job());
    end
    finish_jobs();
  endtask

  // MIXED FORMATS, AND MERGED READS FOR BAGS OF SEVERAL MODES
  // Tables t and t + 4 share their rows, so a hot ID of features f and f + 4 reads one row for
  // bags of two formats and two modes.
  task mixed_body();
    vd_table tables[$];
    bit [31:0] merges;
    for (int format = 0; format < 4; format++) begin
      tables.push_back(format_table(format, $urandom_range(2, 1), format, 1, POLICY_ZERO));
    end
    for (int t = 0; t < 4; t++) tables.push_back(alias_table(tables[t], (t + 1) % 4, (t + 2) % 4));
    use_tables(tables, 16);
    env.setup_ring(3);
    run_one(env.make_job());
    run_one(env.make_job());

    // then formats drawn by the generator
    env.knobs.shared_tables.delete();
    env.knobs.one_table_per_feature = 0;
    env.knobs.tables_min = 3;
    env.knobs.tables_max = 6;
    env.knobs.features_min = 4;
    env.knobs.features_max = 10;
    env.knobs.elems_pct = 30;
    run_one(env.make_job());
    finish_jobs();
    env.read_reg(REG_CNT_MERGES, merges);
    vd_log::check(merges != 0, "no row request was merged into an open read");
  endtask

  // DF AT ITS EDGES ON EVERY FORMAT
  // Feature f reads the table of format f mod 4 with the Df of index f / 4.
  task df_body();
    env.setup_ring(3);
    for (int beats = 2; beats >= 1; beats--) begin
      vd_table tables[$];
      vd_job job;
      for (int format = 0; format < 4; format++) begin
        tables.push_back(format_table(format, beats, $urandom_range(3), 1, POLICY_ZERO));
      end
      use_tables(tables, 24);
      job = env.make_job();
      for (int f = 0; f < job.features; f++) begin
        int capacity;
        int values[6];
        capacity = job.tbl[f%4].capacity();
        values = '{0, 1, 63, 64, capacity, capacity + 1};
        job.fmap_elems[f] = 10'(values[f/4]);
      end
      run_one(job);
    end
    finish_jobs();
    vd_log::check(env.sb.cause_count[CAUSE_BAD_TABLE] != 0, "no bag of a Df above C");
  endtask

  // BAD TABLES OF THE FORMAT RULES
  task bad_tables_body();
    vd_table tables[$];
    vd_job job;
    int beats_of[int];
    tables.push_back(format_table(FMT_INT4, 4, MODE_SUM, 1, POLICY_ZERO));
    tables.push_back(format_table(FMT_INT4, 5, MODE_SUM, 1, POLICY_ZERO));
    tables.push_back(format_table(FMT_INT4_RW, 4, MODE_MEAN, 1, POLICY_ZERO));
    tables.push_back(format_table(FMT_INT4_RW, 5, MODE_MEAN, 1, POLICY_ZERO));
    tables.push_back(format_table(FMT_INT8_RW, 1, MODE_SUM, 1, POLICY_ZERO, 0));
    tables.push_back(format_table(FMT_INT8_RW, 1, MODE_WEIGHTED, 1, POLICY_ZERO, MAX_FRAC));
    tables.push_back(format_table(FMT_INT8_RW, 1, MODE_SUM, 1, POLICY_ZERO, MAX_FRAC + 1));
    tables.push_back(format_table(FMT_INT8, 2, MODE_MAX, 1, POLICY_ZERO, MAX_FRAC));
    tables.push_back(format_table(FMT_INT4, 1, MODE_SUM, 1, POLICY_ZERO, 31));
    tables.push_back(format_table(FMT_INT8_RW, 1, MODE_SUM, 1, POLICY_ZERO, 3));
    tables[9].break_high_bits(3'($urandom_range(7, 1)));
    tables.push_back(format_table(FMT_INT4, 2, MODE_SUM, 1, POLICY_ZERO));
    tables.push_back(format_table(FMT_INT4_RW, 1, MODE_MAX, 1, POLICY_ZERO));
    tables.push_back(format_table(FMT_INT8_RW, 2, MODE_SUM, 1, POLICY_ZERO));
    use_tables(tables, 16);
    env.setup_ring(3);
    job = env.make_job();

    // beats of R against 2R, and 2R of an INT8 row-wise table
    beats_of = '{13: 2, 14: 1, 15: 4};
    foreach (beats_of[f]) begin
      job.fmap_table[f] = 8'(f - 3);
      job.fmap_beats[f] = 4'(beats_of[f]);
    end
    relayout(job);
    run_one(job);
    finish_jobs();
    foreach (tables[t]) vd_log::info($sformatf("table %0d: %s%s", t, tables[t].describe(),
                                               tables[t].bad() ? " (bad)" : ""));
    vd_log::check(env.sb.cause_count[CAUSE_BAD_TABLE] != 0, "no BAD_TABLE bag");
  endtask

  // HEADER CLASSES, PINNED ON ROWS THAT SEVERAL BAGS WANT
  task headers_body();
    vd_table tables[$];
    vd_job job;
    int wanted[longint unsigned];
    longint unsigned shared[$];
    bit [15:0] specials[12][2];
    bit merged_flagged;
    for (int t = 0; t < 6; t++) begin
      tables.push_back(format_table(t % 2 ? FMT_INT4_RW : FMT_INT8_RW, $urandom_range(2, 1), t % 4,
                                    t < 4, POLICY_ERROR));
    end

    // Many non-finite rows in the direct tables, so some bags also get RANGE
    tables[4].nonfinite_pm = 300;
    tables[5].nonfinite_pm = 300;
    use_tables(tables, 12);
    env.setup_ring(3);
    job = env.make_job();
    wanted_rows(job, wanted);
    foreach (wanted[address]) if (wanted[address] > 1) shared.push_back(address);
    shared.shuffle();

    // non-finite scale and bias first, then the finite classes
    specials = '{
        '{FP16_NAN, 16'h3C00},
        '{FP16_INF, 16'h3C00},
        '{16'h8000 | FP16_INF, 16'h3C00},
        '{16'h2C00, FP16_NAN | 16'h8001},
        '{16'h2C00, FP16_INF},
        '{16'h2C00, 16'h8000 | FP16_INF},
        '{16'h0000, 16'h4500},
        '{16'h2C00, 16'h8000},
        '{16'hA400, 16'hC900},
        '{16'h0001, 16'h83FF},
        '{FP16_LARGEST, 16'h8000 | FP16_LARGEST},
        '{16'h8000 | FP16_LARGEST, FP16_LARGEST}
    };
    vd_log::check(shared.size() >= 12, $sformatf("only %0d rows wanted by two bags", shared.size()));
    foreach (specials[i]) begin
      if (i >= shared.size()) break;
      vd_ref::header_pin[shared[i]] = {specials[i][1], specials[i][0]};
    end
    run_one(job);
    finish_jobs();

    // A row wanted by several bags but read fewer times served them merged, and each was flagged
    for (int i = 0; i < 6 && i < shared.size(); i++) begin
      int reads;
      reads = env.cov.reads_of_row.exists(shared[i]) ? env.cov.reads_of_row[shared[i]] : 0;
      vd_log::info($sformatf("non-finite row 0x%0h: %0d bags, %0d reads", shared[i],
                             wanted[shared[i]], reads));
      if (reads > 0 && reads < wanted[shared[i]]) merged_flagged = 1;
    end
    vd_log::check(merged_flagged, "no merged read of a row with a non-finite header");
    vd_log::check(env.sb.cause_count[CAUSE_ROW_QPARAM] != 0, "no ROW_QPARAM bag");
  endtask

  // CLAMPS AND TIES
  // Rows 0 to 3 of each table are pinned whole. At F = 10 a scale of 2^-10 gives S = 256 and a
  // bias of 2048 gives B = 2^29, so elements -1, 0 and 1 put terms at, on and past 2^21 - 1 and
  // -2^21. A scale and bias of 2^-11 give ties at every odd element. At F = 0 a bias of 2^15 or
  // 2^14 puts the weighted term at the limits for weights of 64 and -128.
  static function bit [511:0] pinned_row(int format, bit [15:0] scale, bit [15:0] bias);
    bit [511:0] beat;
    int pattern[] = '{-1, 0, 1, -2, 2, 3, -3, 7, -8, 5};
    beat = '0;
    beat[31:0] = {bias, scale};
    for (int p = vd_ref::header_positions(format); p < vd_ref::positions(format, 1); p++) begin
      int value;
      value = pattern[p%pattern.size()];
      if (format[0]) beat[4*p+:4] = 4'(value);
      else beat[8*p+:8] = 8'(p % 23 == 0 ? (p % 2 ? 127 : -128) : value);
    end
    return beat;
  endfunction

  task clamp_body();
    vd_table tables[$];
    vd_job job;
    bit [15:0] headers[5][4][2];
    bit [31:0] value;
    headers = '{
        '{'{16'h1400, 16'h6800}, '{16'h1400, 16'hE800}, '{16'h1000, 16'h1000}, '{16'h1000, 16'h9000}},
        '{'{16'h0000, 16'h7800}, '{16'h0000, 16'hF800}, '{16'h0000, 16'h7400}, '{16'h0000, 16'h7401}},
        '{'{16'h3800, 16'h3800}, '{16'h3800, 16'hB800}, '{16'h3E00, 16'hB800}, '{16'hBE00, 16'h3800}},
        '{'{16'h1400, 16'h6800}, '{16'h1400, 16'hE800}, '{16'h1400, 16'h67FF}, '{16'h1400, 16'hE7FF}},
        '{'{FP16_NAN, 16'h3C00}, '{16'h3C00, 16'h0000}, '{16'h3C00, 16'h0000}, '{16'h3C00, 16'h0000}}
    };
    for (int format = FMT_INT8_RW; format <= FMT_INT4_RW; format++) begin
      tables.push_back(format_table(format, 1, MODE_SUM, 0, POLICY_ZERO, 10));
      tables.push_back(format_table(format, 1, MODE_WEIGHTED, 0, POLICY_ZERO, 0));
      tables.push_back(format_table(format, 1, MODE_MEAN, 0, POLICY_ZERO, 0));
      tables.push_back(format_table(format, 1, MODE_MAX, 0, POLICY_ZERO, 10));
      tables.push_back(format_table(format, 1, MODE_SUM, 0, POLICY_ZERO, 0));
    end
    foreach (tables[t]) begin
      tables[t].rows = 4;
      tables[t].mult = INT_MAX;
      tables[t].shift = 0;
      for (int row = 0; row < 4; row++) begin
        vd_ref::beat_pin[tables[t].row_address(row)] = pinned_row(
            tables[t].format, headers[t%5][row][0], headers[t%5][row][1]);
      end
    end
    use_tables(tables, 20);
    env.setup_ring(3);
    job = env.make_job();
    for (int i = 0; i < job.num_ids; i++) begin
      job.ids[i] = job.ids[i] % 4;
      if (i % 3 == 0) job.weights[i] = byte'(i % 2 ? 64 : -128);
    end
    run_one(job);
    finish_jobs();

    // counters through the register slave against the model
    vd_log::check(env.sb.clamps_min == env.sb.clamps_max && env.sb.clamps_min != 0, $sformatf(
                  "clamped terms of the model %0d to %0d", env.sb.clamps_min, env.sb.clamps_max));
    env.expect_reg(REG_CNT_DQ_CLAMP, env.sb.clamps_min, '1, "CNT_DQ_CLAMP");
    env.expect_reg(REG_ERR_QPARAM, env.sb.cause_count[CAUSE_ROW_QPARAM], '1, "ERR_QPARAM");
    vd_log::check(env.sb.cause_count[CAUSE_ROW_QPARAM] != 0, "no ROW_QPARAM bag");
    env.write_reg(REG_CONTROL, (1 << CONTROL_ENABLE) | (1 << CONTROL_CLR_COUNTERS));
    env.expect_reg(REG_CNT_DQ_CLAMP, 0, '1, "CNT_DQ_CLAMP after CLR_COUNTERS");
    env.expect_reg(REG_ERR_QPARAM, 0, '1, "ERR_QPARAM after CLR_COUNTERS");
  endtask

  // CACHE HITS OF INT4 AND ROW-WISE ROWS, KEPT ACROSS JOBS
  task cache_body();
    bit [31:0] hits;
    bit [31:0] flushes;
    env.setup_ring(3);
    for (int j = 0; j < env.arg("JOBS", 3); j++) run_one(env.make_job());
    finish_jobs();
    env.read_reg(REG_CNT_CACHE_HIT, hits);
    env.read_reg(REG_CNT_CACHE_FLUSH, flushes);
    vd_log::info($sformatf("cache hits %0d, flushes %0d", hits, flushes));
    if (env.cache_kb != 0) begin
      vd_log::check(hits != 0, "no cache hit");
      vd_log::check_eq("CNT_CACHE_FLUSH with every later job kept", flushes, 1);
    end
  endtask

  virtual task body();
    case (variant)
      "format_modes": modes_body();
      "format_mixed": mixed_body();
      "format_df": df_body();
      "format_bad_tables": bad_tables_body();
      "format_headers": headers_body();
      "format_clamp": clamp_body();
      "format_cache": cache_body();
      default: vd_log::error({"no format case ", variant});
    endcase
  endtask
endclass

// Interaction jobs over INT4 and row-wise features, with Df below Rf * 64
class vd_test_format_inter extends vd_test_inter;
  function new(vd_env env);
    super.new(env, "format");
  endfunction

  virtual function void configure();
    super.configure();
    env.knobs.fmt_mask = 15;
    env.knobs.elems_pct = 40;
    env.knobs.beats_max = 4;
    env.knobs.header_mask = (1 << NUM_HDR_CLASSES) - 1;
    env.knobs.nonfinite_pm = 10;
    check_sample_count = 1;
  endfunction
endclass

function vd_test make_format_test(string name, vd_env env);
  vd_test_format format_test;
  vd_test_format_inter inter;
  if (name == "format_inter") begin
    inter = new(env);
    return inter;
  end
  if (name inside {"format_modes", "format_mixed", "format_df", "format_bad_tables",
                   "format_headers", "format_clamp", "format_cache"}) begin
    format_test = new(env, name);
    return format_test;
  end
  return null;
endfunction
