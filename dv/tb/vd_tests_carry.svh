// NON-FINITE HEADERS ON MERGED READS AND BESIDE OTHER CAUSES
class vd_test_format_flagged extends vd_test_format;
  localparam int FETCH_POSITION = 4;  // of the ID whose beat answers SLVERR

  function new(vd_env env, string variant);
    super.new(env, variant);
  endfunction

  virtual function void configure();
    vd_knobs k = env.knobs;
    super.configure();
    k.samples_min = 6;
    k.samples_max = 6;
    k.empty_pct = 0;
    k.oor_pct = 0;
    k.repeat_pct = 0;
    k.hot_pct = 0;
    k.nonfinite_pm = 0;
    case (variant)
      "format_merged_nonfinite": begin
        k.len_min = 3;
        k.len_max = 6;
        env.row.lat_min = env.arg("LAT", 400);
        env.row.lat_max = env.row.lat_min + 100;
      end
      "format_qparam_causes": begin
        k.len_min = 8;
        k.len_max = 8;
        env.wdog_target = env.arg("WDOG", 400);

        // Expiries decide how many reads a row takes
        env.check_merges = 0;
      end
      default: ;
    endcase
  endfunction

  function int reads_of(longint unsigned address);
    return env.cov.reads_of_row.exists(address) ? env.cov.reads_of_row[address] : 0;
  endfunction

  // MERGED READS OF NON-FINITE ROWS
  // Four direct row-wise tables of six rows, rows 0 to 2 with a NaN or infinite header. The
  // bags of even samples read all three and those of odd samples only finite rows. Features
  // f and f + 4 share a table, so two bags of one sample ask for each flagged row within four
  // bags of each other, and reads of 400 cycles or more keep the first one open.
  task merged_nonfinite_body();
    vd_table tables[$];
    vd_job job;
    int wanted[longint unsigned];
    bit [31:0] headers[3];
    bit [31:0] merges;
    int formats[4] = '{FMT_INT8_RW, FMT_INT4_RW, FMT_INT8_RW, FMT_INT4_RW};
    headers = '{
        {16'h3C00, FP16_NAN},
        {FP16_INF, 16'h2C00},
        {FP16_NAN | 16'h8000, FP16_INF | 16'h8000}
    };
    foreach (formats[t]) begin
      tables.push_back(format_table(formats[t], 1 + t / 2, t, 0, POLICY_ZERO));
      tables[t].rows = 6;
      for (int row = 0; row < 3; row++)
      vd_ref::header_pin[tables[t].row_address(row)] = headers[row];
    end
    use_tables(tables, 8);
    env.setup_ring(3);
    job = env.make_job();
    for (int k = 0; k < job.bags(); k++) begin
      bit flagged = (k / job.features) % 2 == 0;
      for (int i = job.offsets[k]; i < job.offsets[k+1]; i++) begin
        int position = i - job.offsets[k];
        job.ids[i] = flagged && position < 3 ? position : 3 + $urandom_range(2);
      end
    end
    wanted_rows(job, wanted);
    run_one(job);
    finish_jobs();

    // every flagged row served more bags than it had reads
    foreach (tables[t]) begin
      for (int row = 0; row < 3; row++) begin
        longint unsigned address = tables[t].row_address(row);
        int bags = wanted.exists(address) ? wanted[address] : 0;
        vd_log::info($sformatf(
                     "table %0d row %0d, header 0x%08h: %0d bags, %0d reads",
                     t,
                     row,
                     headers[row],
                     bags,
                     reads_of(
                         address
                     )
                     ));
        vd_log::check(reads_of(address) > 0 && reads_of(address) < bags, $sformatf(
                      "table %0d row %0d: %0d reads for %0d bags, no merged read",
                      t,
                      row,
                      reads_of(
                          address
                      ),
                      bags
                      ));
      end
    end
    env.read_reg(REG_CNT_MERGES, merges);
    vd_log::check(merges != 0, "no row request was merged into an open read");
    vd_log::check(env.sb.cause_count[CAUSE_ROW_QPARAM] != 0, "no ROW_QPARAM bag");
  endtask

  // 256-bit beat of the ID at a position
  function longint unsigned id_beat(vd_job job, int position);
    return (job.ids_addr + 8 * position) >> 5;
  endfunction

  // ROW_QPARAM WITH RANGE, FETCH, ROW_ERR AND ROW_TIMEOUT
  // Two direct row-wise tables of eight rows under the error policy. Rows 0 and 1 have a NaN or
  // infinite header, row 2 answers SLVERR on its header beat and row 3 comes after three
  // watchdogs. Every bag of eight IDs starts with row 0 or 1 and takes its other causes from
  // its place in the job: an ID out of range, row 2, row 3, an ID beat answered with SLVERR,
  // all four, or none.
  task qparam_causes_body();
    vd_table tables[$];
    vd_job job;
    int late_causes[4] = '{CAUSE_RANGE, CAUSE_FETCH, CAUSE_ROW_ERR, CAUSE_ROW_TIMEOUT};
    int with_cause[NUM_CAUSES];
    int alone;
    int all_four;
    int seen_with_other;
    for (int t = 0; t < 2; t++) begin
      tables.push_back(
          format_table(
          t ? FMT_INT4_RW : FMT_INT8_RW, 1 + t, t ? MODE_WEIGHTED : MODE_SUM, 0, POLICY_ERROR));
      tables[t].rows = 8;
      vd_ref::header_pin[tables[t].row_address(0)] = {16'h3C00, FP16_NAN};
      vd_ref::header_pin[tables[t].row_address(1)] = {FP16_INF, 16'h2C00};
      env.row.poison[tables[t].row_address(2)] = RESP_SLVERR;
      env.row.slow[tables[t].row_address(3)] = 3 * env.wdog_target;
    end
    use_tables(tables, 4);
    env.setup_ring(3);
    job = env.make_job();

    // The ID beat of position 4 lies within positions 1 to 7, and the other causes take the
    // positions outside it
    for (int k = 0; k < job.bags(); k++) begin
      int lo = job.offsets[k];
      int pattern = k % 6;
      int causes[$];
      vd_log::check(job.offsets[k+1] - lo == 8, $sformatf("bag %0d not of eight IDs", k));
      for (int i = lo; i < job.offsets[k+1]; i++) job.ids[i] = 4 + $urandom_range(3);
      job.ids[lo] = k % 2;
      case (pattern)
        0: causes = '{8 + $urandom_range(1000)};
        1: causes = '{2};
        2: causes = '{3};
        4: causes = '{8 + $urandom_range(1000), 2, 3};
        default: ;
      endcase
      for (int i = lo + 1; i < lo + 8 && causes.size() != 0; i++) begin
        if (pattern inside {3, 4} && id_beat(job, i) == id_beat(job, lo + FETCH_POSITION)) continue;
        job.ids[i] = causes.pop_front();
      end
      if (pattern inside {3, 4}) begin
        longint unsigned beat = id_beat(job, lo + FETCH_POSITION) << 5;
        env.mem.add_error_range(beat, beat + 32, 1, 0, RESP_SLVERR);
      end
    end
    run_one(job);
    finish_jobs();

    // The model's certain causes of each bag, which the status word check has matched
    for (int k = 0; k < job.bags(); k++) begin
      vd_bag_result expected = env.sb.evaluate_bag(job, k, 1);
      bit [31:0] word = job.status_words.size() > k ? job.status_words[k] : 0;
      if (word[CAUSE_ROW_QPARAM] && word[CAUSE_ROW_TIMEOUT:CAUSE_RANGE] != 0) seen_with_other++;
      if (!expected.must[CAUSE_ROW_QPARAM]) continue;
      if (expected.must == 1 << CAUSE_ROW_QPARAM) alone++;
      foreach (late_causes[c]) with_cause[late_causes[c]] += expected.must[late_causes[c]];
      if (expected.must[CAUSE_ROW_TIMEOUT:CAUSE_RANGE] == 4'hF) all_four++;
    end
    vd_log::info($sformatf(
                 "ROW_QPARAM bags of the model: alone %0d, with RANGE %0d, FETCH %0d, ROW_ERR %0d, ROW_TIMEOUT %0d, all four %0d; status words with another cause %0d",
                 alone,
                 with_cause[CAUSE_RANGE],
                 with_cause[CAUSE_FETCH],
                 with_cause[CAUSE_ROW_ERR],
                 with_cause[CAUSE_ROW_TIMEOUT],
                 all_four,
                 seen_with_other
                 ));
    vd_log::check(job.evaluated, "the job was not checked bag by bag");
    vd_log::check(alone != 0, "no bag with ROW_QPARAM alone");
    foreach (late_causes[c]) begin
      vd_log::check(with_cause[late_causes[c]] != 0, $sformatf(
                    "no bag with ROW_QPARAM and cause %0d", late_causes[c]));
    end
    vd_log::check(all_four != 0, "no bag with ROW_QPARAM and all four other causes");
    vd_log::check(seen_with_other != 0, "no status word with ROW_QPARAM and another cause");
  endtask

  virtual task body();
    case (variant)
      "format_merged_nonfinite": merged_nonfinite_body();
      "format_qparam_causes": qparam_causes_body();
      default: vd_log::error({"no format case ", variant});
    endcase
  endtask
endclass

// INTERACTION RESULTS BEHIND A HELD WRITE PORT
// Four Gram jobs of F = 2, one for each diagonal and output width, so every sample is one
// result beat and its status word. AWREADY and WREADY are held low for stretches of 1,000
// cycles, and the results back up from the writer into the result queue.
class vd_test_inter_out_full extends vd_test_inter;
  localparam string DATA_FULL = "vd_inter_out_sva.c_data_fifo_full";
  localparam string META_FULL = "vd_inter_out_sva.c_meta_fifo_full";

  function new(vd_env env);
    super.new(env, "out_full");
  endfunction

  virtual function void configure();
    super.configure();
    env.knobs.samples_min = 16;
    env.knobs.samples_max = 16;
    env.knobs.features_min = 2;
    env.knobs.features_max = 2;
    env.knobs.beats_min = 1;
    env.knobs.beats_max = 1;
    env.knobs.len_min = 1;
    env.knobs.len_max = 3;
    env.knobs.oor_pct = 0;
    gen.project_pct = 0;
    check_sample_count = 1;
    env.mem.log_writes = 1;
    env.max_cycles = 2_000_000;
  endfunction

  function bit jobs_done();
    return env.sb.finished_count() >= env.sb.visible;
  endfunction

  function bit inter_burst_since(int seen);
    for (int i = seen; i < env.mem.write_log.size(); i++) begin
      if (env.mem.write_log[i].id == WRITE_INTER) return 1;
    end
    return 0;
  endfunction

  function bit both_full(longint data_before, longint meta_before);
    return vd_cover_hits::count(DATA_FULL) > data_before &&
        vd_cover_hits::count(META_FULL) > meta_before;
  endfunction

  virtual task body();
    longint data_before;
    longint meta_before;
    longint start;
    int hold;
    int holds;
    hold = env.arg("HOLD", 1000);

    // hits from before the first reset are not counted
    data_before = vd_cover_hits::count(DATA_FULL);
    meta_before = vd_cover_hits::count(META_FULL);
    env.setup_ring(3);
    for (int j = 0; j < 4; j++) submit(make_job(-1, j));
    env.doorbell();

    start = env.cycle;
    while (env.sb.inter.first_write_cycle < 0 && env.cycle - start < 200_000)
      @(posedge env.vif.clk);
    vd_log::check(env.sb.inter.first_write_cycle >= 0, "no interaction write before the hold");

    // The queue keeps its last entry for a status word, so it fills only when the hold finds a
    // sample's last result as its seventh entry. Each hold therefore starts one cycle later
    // after an interaction burst than the one before, until both FIFOs were seen full.
    while (!jobs_done() && !both_full(
        data_before, meta_before
    )) begin
      int seen = env.mem.write_log.size();
      while (!jobs_done() && !inter_burst_since(seen)) @(posedge env.vif.clk);
      env.wait_cycles(holds % 8);
      env.mem.aw_hold_until = env.cycle + hold;
      env.mem.w_hold_until  = env.cycle + hold;
      env.wait_cycles(hold);
      holds++;
    end
    env.wait_done();
    check_all();

    vd_log::info($sformatf(
                 "%0d write port holds of %0d cycles; data FIFO full in %0d cycles, meta FIFO in %0d",
                 holds,
                 hold,
                 vd_cover_hits::count(
                     DATA_FULL
                 ) - data_before,
                 vd_cover_hits::count(
                     META_FULL
                 ) - meta_before
                 ));
    vd_log::check(vd_cover_hits::count(DATA_FULL) > data_before, {
                  "cover point ", DATA_FULL, " not reached"});
    vd_log::check(vd_cover_hits::count(META_FULL) > meta_before, {
                  "cover point ", META_FULL, " not reached"});
  endtask
endclass

function vd_test make_carry_test(string name, vd_env env);
  vd_test_format_flagged flagged;
  vd_test_inter_out_full out_full;
  case (name)
    "format_merged_nonfinite", "format_qparam_causes": begin
      flagged = new(env, name);
      return flagged;
    end
    "inter_out_full": begin
      out_full = new(env);
      return out_full;
    end
    default: return null;
  endcase
endfunction
