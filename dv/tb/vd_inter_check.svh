// INTERACTION SCOREBOARD
class vd_inter_check;
  vd_scoreboard sb;

  // totals since the counters were last cleared
  longint samples_written;
  bit samples_exact = 1;
  longint dense_errors;
  longint weight_error_jobs;
  longint saturated;
  longint samples_checked;
  longint first_write_cycle;
  longint block_write_cycle[longint unsigned];  // latest AW that covered each output block

  // dense reads against the outputs written and the rows returned
  int dense_lead_max;
  longint dense_reads_checked;
  longint dense_rows_checked;
  vd_job dense_job[$];
  int dense_sample[$];
  longint dense_cycle[$];

  function new(vd_scoreboard sb);
    this.sb = sb;
    clear_totals();
  endfunction

  function void clear_totals();
    samples_written = 0;
    samples_exact = 1;
    dense_errors = 0;
    weight_error_jobs = 0;
    saturated = 0;
    samples_checked = 0;
    first_write_cycle = -1;
    block_write_cycle.delete();
    dense_lead_max = 0;
    dense_reads_checked = 0;
    dense_rows_checked = 0;
    dense_job.delete();
    dense_sample.delete();
    dense_cycle.delete();
  endfunction

  // DENSE READS AHEAD OF THE TILE
  // The dense vector of sample s is read only after the tile has taken every embedding of
  // sample s - 3, so every row of that sample's good bags has returned on the row port. Rows a
  // lookup may serve are left out. The samples before s whose output is not yet on AW are only
  // logged, because finished outputs may wait in the write path.
  static function bit tile_job(vd_job job);
    return job.fetched && !job.dropped && !job.table_err && !job.desc_err &&
        vd_inter_area::active(job);
  endfunction

  static function longint unsigned last_block(vd_job job, int s);
    return (job.inter_addr + longint'(s + 1) * job.inter_shape().sample_bytes() - 1) >> 5;
  endfunction

  function void on_dense_read(longint unsigned lo, longint unsigned hi, longint cycle);
    int pending;
    if (sb.abort_lo >= 0) return;
    foreach (sb.jobs[j]) begin
      vd_job job = sb.jobs[j];
      int s;
      if (!tile_job(job)) continue;
      if (!vd_inter_area::in_dense(job, lo, hi)) begin
        if (job.record_seen) continue;
        for (int t = 0; t < job.samples; t++) begin
          pending += !block_write_cycle.exists(last_block(job, t));
        end
        continue;
      end
      s = (hi - 1 - job.dense_addr) / (64 * job.r0());
      if (s >= job.samples) s = job.samples - 1;
      for (int t = 0; t < s; t++) pending += !block_write_cycle.exists(last_block(job, t));
      if (pending > dense_lead_max) dense_lead_max = pending;
      dense_job.push_back(job);
      dense_sample.push_back(s);
      dense_cycle.push_back(cycle);
      return;
    end
  endfunction

  function void on_write(longint unsigned address, int beats, longint cycle);
    if (first_write_cycle < 0) first_write_cycle = cycle;
    for (int b = 0; b < beats; b++) block_write_cycle[(address>>5)+b] = cycle;
  endfunction

  // Mean spacing of the sample completions after the first, as seen on AW
  function real cycles_per_sample(vd_job job);
    longint done[$];
    int size;
    size = job.inter_shape().sample_bytes();
    for (int s = 0; s < job.samples; s++) begin
      longint unsigned block;
      block = (job.inter_addr + longint'(s + 1) * size - 1) >> 5;
      if (!block_write_cycle.exists(block)) return 0.0;
      done.push_back(block_write_cycle[block]);
    end
    if (done.size() < 2) return 0.0;
    return real'(done[done.size()-1] - done[0]) / real'(done.size() - 1);
  endfunction

  // Outcome of a byte range of reads: 0 some block never read, 1 every block OKAY,
  // 2 some block answered with an error only, 3 some block answered both ways
  function byte range_state(longint unsigned address, longint unsigned size);
    bit unread = 0;
    bit failed = 0;
    bit mixed = 0;
    for (longint unsigned block = address >> 5; block < (address + size + 31) >> 5; block++) begin
      byte state;
      state = sb.mem.read_seen.exists(block) ? sb.mem.read_seen[block] : 8'd0;
      if (state == 0) unread = 1;
      if (state == 2) failed = 1;
      if (state == 3) mixed = 1;
    end
    if (failed) return 2;
    if (mixed) return 3;
    if (unread) return 0;
    return 1;
  endfunction

  // A weight error may be flagged only when a weight beat of the job got an error response,
  // and never in a record of a job that ended without its bags
  function void check_record_flag(vd_job job, bit [31:0] result_word);
    bit possible;
    possible = vd_inter_area::active(job) && job.control[JC_PROJECT] &&
        range_state(job.proj_addr, vd_inter_area::weight_size(job)) >= 2 &&
        !(result_word[7:0] inside {RESULT_BAD_DESC, RESULT_DESC_FETCH, RESULT_ABORTED});
    if (!possible) begin
      vd_log::check_eq($sformatf("job %0d record result bit 8 (no weight error)", job.index),
                       result_word[RESULT_PROJ_ERR_BIT], 0);
    end
  endfunction

  // Embedding of bag k as the model produced it, zero for a bad bag
  function void bag_embedding(vd_job job, int k, output byte embedding[]);
    vd_bag_result expected;
    bit [31:0] word;
    expected = sb.evaluate_bag(job, k, 1);
    embedding = expected.embedding;
    word = job.status_words.size() > k ? job.status_words[k] : 32'd0;
    if (word[NUM_CAUSES-1:0] != 0 || !expected.good_possible) begin
      foreach (embedding[i]) embedding[i] = 0;
    end
  endfunction

  // Rows of sample s - 3 against the first dense read of sample s, once the statuses are known
  function void check_dense_order(vd_job job);
    longint first_read[int];
    foreach (dense_job[i]) begin
      if (dense_job[i] == job && !first_read.exists(dense_sample[i]))
        first_read[dense_sample[i]] = dense_cycle[i];
    end
    foreach (first_read[s]) begin
      int u;
      u = s - 3;
      if (u < 0) continue;
      dense_reads_checked++;
      for (int f = 0; f < job.features; f++) begin
        int k;
        int table_number;
        vd_table table_desc;
        longint unsigned list[$];
        k = u * job.features + f;
        table_number = job.fmap_table[f];
        if (table_number >= job.tables || job.status_words.size() <= k) continue;
        if (job.status_words[k][NUM_CAUSES-1:0] != 0) continue;
        table_desc = job.tbl[table_number];
        if (sb.cov.cache_kb != 0 && table_desc.mask != 0) continue;
        job.bag_ids(k, list);
        foreach (list[i]) begin
          row_site_t site;
          vd_row_mem port_mem;
          longint unsigned address;
          if (!vd_scoreboard::locate_row(job, table_desc, list[i], site)) continue;
          port_mem = sb.rows[site.port];
          address  = site.address;
          dense_rows_checked++;
          vd_log::check(port_mem.first_return.exists(address
                        ) && port_mem.first_return[address] < first_read[s], $sformatf(
                        "job %0d: dense vector of sample %0d read at cycle %0d before row 0x%0h of bag %0d (sample %0d) returned",
                        job.index,
                        s,
                        first_read[s],
                        address,
                        k,
                        u
                        ));
        end
      end
    end
  endfunction

  // CHECK ONE FINISHED JOB
  function void check_job(vd_job job);
    vd_inter_shape shape;
    byte weight_state;
    bit weight_err;
    bit [31:0] result_word;
    string name;
    if (!job.control[JC_INTERACT]) return;
    name  = $sformatf("job %0d", job.index);
    shape = job.inter_shape();
    if (sb.cov != null) sb.cov.on_inter_job(job);
    if (sb.abort_lo < 0) check_dense_order(job);

    // projection weights
    weight_err = 0;
    if (shape.project) begin
      weight_state = range_state(job.proj_addr, shape.weight_bytes());
      vd_log::check(weight_state != 0, $sformatf("%s: projection weights not fully read", name));
      weight_err = weight_state == 2;
      if (weight_state == 3) begin
        // read more than once with both answers: take the record's word for it
        weight_err = sb.mem.read32((job.record_addr & ~64'h1F) + 4) >> RESULT_PROJ_ERR_BIT;
      end
      if (!job.record_err) begin
        result_word = sb.mem.read32((job.record_addr & ~64'h1F) + 4);
        vd_log::check_eq({name, " record result bit 8 (weight error)"},
                         result_word[RESULT_PROJ_ERR_BIT], weight_err);
      end
      weight_error_jobs += weight_err;
    end

    for (int s = 0; s < job.samples; s++) check_sample(job, shape, s, weight_err);
  endfunction

  function void check_sample(vd_job job, vd_inter_shape shape, int s, bit weight_err);
    byte x[];
    byte row[];
    byte image[];
    byte dense_state;
    bit dense_err;
    int sample_saturated;
    longint unsigned address;
    string name;
    name = $sformatf("job %0d sample %0d (%s)", job.index, s, shape.describe());
    address = job.inter_addr + longint'(s) * shape.sample_bytes();

    // X: the dense vector, then every feature's embedding
    vd_inter_ref::clear_x(shape, x);
    row = new[shape.depth()];
    foreach (row[k]) row[k] = job.dense[s*shape.depth()+k];
    vd_inter_ref::put_row(shape, x, 0, row);
    for (int f = 0; f < job.features; f++) begin
      bag_embedding(job, s * job.features + f, row);
      vd_inter_ref::put_row(shape, x, f + 1, row);
    end

    // dense vector outcome
    dense_state = range_state(job.dense_addr + longint'(s) * shape.depth(), shape.depth());
    vd_log::check(dense_state != 0, $sformatf("%s: dense vector not fully read", name));
    dense_err = dense_state == 2;
    if (dense_state == 3) dense_err = sb.mem.read_byte(address) >> IS_FETCH;
    dense_errors += dense_err;

    // every byte of the sample's output
    vd_inter_ref::sample_image(shape, x, job.proj_weights, dense_err, weight_err, image,
                               sample_saturated);
    saturated += sample_saturated;
    if (sb.cov != null) sb.cov.on_inter_sample(shape, dense_err, sample_saturated);
    samples_written++;
    samples_checked++;
    vd_log::checks++;
    foreach (image[i]) begin
      byte got;
      got = sb.mem.read_byte(address + i);
      if (!sb.mem.written(address + i) || got != image[i]) begin
        vd_log::error($sformatf(
                      "%s: byte %0d at 0x%0h (%s) is 0x%02h%s, expected 0x%02h",
                      name,
                      i,
                      address + i,
                      shape.locate(
                          i
                      ),
                      got,
                      sb.mem.written(
                          address + i
                      ) ? "" : " (not written)",
                      image[i]
                      ));
        break;
      end
    end
  endfunction
endclass
