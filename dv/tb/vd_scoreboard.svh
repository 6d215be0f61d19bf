// CACHE COUNTER MODEL
// Expected cache counters from the checked jobs in ring order. Hits plus misses are every row
// read of a table with a nonzero mask that was handed on, and flushes follow the keep rule and
// the aborts. Which lookups hit, and so fills and evictions, depend on timing. Fills are exact
// while one resident set lasts the whole run, every cached table has mask 0xF, no set is asked
// for more than four rows and every such row read returns OKAY, because every row then fills
// once and nothing is evicted. Otherwise fills and evictions are checked by bounds.
typedef class vd_scoreboard;

// Where a request's row is read: the port, the byte address there and the table row
typedef struct {
  bit port;
  longint unsigned address;
  longint unsigned row;
} row_site_t;

class vd_cache_expect;
  int cache_kb;
  longint lookups_min;
  longint lookups_max;
  longint flushes_min;
  longint flushes_max;
  longint fills;
  bit fills_exact;
  longint lines_max;  // lines that can be valid at once, summed over the resident sets
  bit resident_known;
  bit resident_valid;
  vd_table resident[int];
  bit [31:0] resident_row1;  // port-1 offset of the job that made the set resident
  int resident_line;
  bit rows_seen[string];
  int rows_in_set[int];
  int jobs_seen;
  int abort_marks[$];  // jobs submitted before each abort

  function void clear();
    lookups_min = 0;
    lookups_max = 0;
    flushes_min = 0;
    flushes_max = 0;
    fills = 0;
    fills_exact = 1;
    lines_max = 0;
    resident_known = 1;
    resident_valid = 0;
    resident.delete();
    resident_line = 0;
    rows_seen.delete();
    rows_in_set.delete();
    jobs_seen = 0;
    abort_marks.delete();
  endfunction

  function new();
    clear();
  endfunction

  static function int line_beats(vd_job job);
    int line = 0;
    foreach (job.tbl[t]) begin
      if (!job.tbl[t].bad() && job.tbl[t].mask != 0 && job.tbl[t].beats > line)
        line = job.tbl[t].beats;
    end
    return line;
  endfunction

  // An invalid table never takes part, even with a nonzero mask. The port-1 offset counts once
  // a cached table of the job reads from port 1.
  function bit keep_honoured(vd_job job);
    bit port1;
    if (!job.control[3] || !resident_valid || line_beats(job) != resident_line) return 0;
    port1 = 0;
    foreach (job.tbl[t]) begin
      if (job.tbl[t].bad() || job.tbl[t].mask == 0) continue;
      if (!resident.exists(t)) return 0;
      if (job.tbl[t].base != resident[t].base || job.tbl[t].rows != resident[t].rows ||
          job.tbl[t].beats != resident[t].beats || job.tbl[t].hashed != resident[t].hashed ||
          job.tbl[t].seed != resident[t].seed || job.tbl[t].mask != resident[t].mask ||
          job.tbl[t].place != resident[t].place)
        return 0;
      if (job.tbl[t].place != PLACE_PORT0) port1 = 1;
    end
    return !port1 || job.row1_offset == resident_row1;
  endfunction

  function void make_resident(vd_job job);
    resident.delete();
    foreach (job.tbl[t]) begin
      if (!job.tbl[t].bad() && job.tbl[t].mask != 0) resident[t] = job.tbl[t];
    end
    resident_line  = line_beats(job);
    resident_row1  = job.row1_offset;
    resident_valid = 1;
    resident_known = 1;
    lines_max += CACHE_WAYS * vd_cache_ref::sets(cache_kb, resident_line);
    if (flushes_max > 1) fills_exact = 0;
    rows_seen.delete();
    rows_in_set.delete();
  endfunction

  // An abort takes effect between the jobs submitted before it and those after
  function void mark_abort(int submitted);
    abort_marks.push_back(submitted);
  endfunction

  function void aborts_before(int index);
    while (abort_marks.size() > 0 && abort_marks[0] <= index) begin
      void'(abort_marks.pop_front());
      note_abort();
    end
  endfunction

  // An abort invalidates the cache and abandons its fills
  function void note_abort();
    if (cache_kb == 0) return;
    flushes_min++;
    flushes_max++;
    fills_exact = 0;
    resident_known = 1;
    resident_valid = 0;
    resident.delete();
  endfunction

  // Lookups of one item: 1 when it reads a row, 0 when it reads none, 2 when either can be
  function int id_lookups(vd_scoreboard sb, vd_job job, vd_table table_desc, int i,
                          longint unsigned id, byte id_state, output row_site_t site);
    byte weight_state;
    weight_state = (table_desc.mode == MODE_WEIGHTED) ? sb.block_state(job.weights_addr + i) : 8'd1;
    if (id_state == 2 || weight_state == 2) return 0;
    if (!vd_scoreboard::locate_row(job, table_desc, id, site)) return 0;
    if (id_state != 1 || weight_state != 1) return 2;
    return 1;
  endfunction

  function void add_job(vd_scoreboard sb, vd_job job);
    longint low;
    longint high;
    bit fills_fit;
    string keys[$];
    longint unsigned item_ids[$];
    byte item_state[$];
    aborts_before(jobs_seen);
    jobs_seen++;
    if (cache_kb == 0) return;
    if (job.dropped || job.desc_err || job.desc_bad() || job.table_err) return;
    low = 0;
    high = 0;
    fills_fit = 1;
    for (int k = 0; k < job.bags(); k++) begin
      int table_number;
      vd_table table_desc;
      byte offset_state;
      table_number = job.fmap_table[k%job.features];
      if (table_number >= job.tables) continue;
      table_desc = job.tbl[table_number];
      if (!job.feature_table_ok(k % job.features) || table_desc.mask == 0) continue;
      if (!job.bounds_ok(k)) continue;
      offset_state = sb.bounds_state(job, k);
      if (offset_state == 2) continue;
      sb.item_states(job, k, item_ids, item_state);
      foreach (item_ids[j]) begin
        row_site_t site;
        vd_row_mem port_mem;
        int count;
        count = id_lookups(sb, job, table_desc, job.offsets[k] + j, item_ids[j], item_state[j],
                           site);
        if (offset_state != 1 && count == 1) count = 2;
        if (!job.evaluated && count == 1) count = 2;
        if (count == 0) continue;
        high++;
        if (count == 1) low++;
        port_mem = sb.rows[site.port];
        if (table_desc.mask != 4'hF || count != 1 || !port_mem.outcome.exists(
                site.address
            ) || port_mem.outcome[site.address] != OUTCOME_GOOD)
          fills_fit = 0;
        keys.push_back($sformatf("%0d/%0h", table_number, site.row));
      end
    end
    lookups_min += low;
    lookups_max += high;
    if (high == 0) return;

    // The first lookup decides keep or invalidate
    if (low == 0) begin
      flushes_max++;
      fills_exact = 0;
      if (!job.control[3]) make_resident(job);
      else resident_known = 0;
      return;
    end
    if (!resident_known) begin
      flushes_max++;
      fills_exact = 0;
      if (!job.control[3]) begin
        flushes_min++;
        make_resident(job);
      end
      return;
    end
    if (!keep_honoured(job)) begin
      flushes_min++;
      flushes_max++;
      make_resident(job);
    end
    if (!fills_fit) fills_exact = 0;
    if (!fills_exact) return;
    foreach (keys[n]) begin
      int table_number;
      longint unsigned row_index;
      int set;
      if (rows_seen.exists(keys[n])) continue;
      rows_seen[keys[n]] = 1;
      void'($sscanf(keys[n], "%d/%h", table_number, row_index));
      set = vd_cache_ref::set_of(cache_kb, resident_line, table_number, row_index);
      rows_in_set[set] = rows_in_set.exists(set) ? rows_in_set[set] + 1 : 1;
      if (rows_in_set[set] > CACHE_WAYS) fills_exact = 0;
      fills++;
    end
  endfunction

  // Counters read at the end against the expectation
  function void check(longint hit, longint miss, longint fill, longint evict, longint flush);
    aborts_before(32'h7FFF_FFFF);
    if (cache_kb == 0) begin
      vd_log::check(
          hit == 0 && miss == 0 && fill == 0 && evict == 0 && flush == 0, $sformatf(
          "cache counters move without a cache: %0d %0d %0d %0d %0d", hit, miss, fill, evict, flush
          ));
      return;
    end
    if (lookups_min == lookups_max) begin
      vd_log::check_eq("CNT_CACHE_HIT plus CNT_CACHE_MISS", hit + miss, lookups_min);
    end else begin
      vd_log::check(hit + miss >= lookups_min && hit + miss <= lookups_max, $sformatf(
                    "cache hits %0d plus misses %0d outside the %0d to %0d lookups",
                    hit,
                    miss,
                    lookups_min,
                    lookups_max
                    ));
    end
    if (flushes_min == flushes_max) begin
      vd_log::check_eq("CNT_CACHE_FLUSH", flush, flushes_min);
    end else begin
      vd_log::check(flush >= flushes_min && flush <= flushes_max, $sformatf(
                    "CNT_CACHE_FLUSH %0d outside %0d to %0d", flush, flushes_min, flushes_max));
    end
    vd_log::check(fill <= miss, $sformatf("CNT_CACHE_FILL %0d above %0d misses", fill, miss));
    vd_log::check(evict <= fill, $sformatf("CNT_CACHE_EVICT %0d above %0d fills", evict, fill));
    vd_log::check(fill - evict <= lines_max, $sformatf(
                  "fills %0d less evictions %0d leave more lines than the %0d of the resident sets",
                  fill,
                  evict,
                  lines_max
                  ));
    if (fills_exact && lookups_min == lookups_max) begin
      vd_log::check_eq("CNT_CACHE_FILL of rows that all fit", fill, fills);
      vd_log::check_eq("CNT_CACHE_EVICT of rows that all fit", evict, 0);
    end
  endfunction
endclass

// SCOREBOARD AND TRANSACTION-LEVEL REFERENCE MODEL
class vd_bag_result;
  bit [NUM_CAUSES-1:0] must;
  bit [NUM_CAUSES-1:0] may;
  bit good_possible;
  bit unread;  // an offset, ID, weight or row the bag needs was never read
  int saturated;
  byte embedding[];
  int clamps_min;  // clamped terms the pool certainly pooled for the bag
  int clamps_max;  // and those it may have pooled
  bit [2:0] clamp_kinds;  // a term clamped high, low, or by the weight
  vd_packed_outcome outcome;  // a packed bag's decoding, when it got that far
endclass

class vd_scoreboard;
  vd_row_mem row;  // port 0
  vd_row_mem rows[2];
  vd_axi_mem mem;
  vd_inter_check inter;
  vd_cover cov;
  vd_job jobs[$];  // jobs of the current reset epoch, in ring order
  vd_job all_jobs[$];
  int next_fetch;
  int visible;  // jobs made visible by the doorbell
  longint unsigned ring_base;
  int ring_log2;
  longint abort_lo = -1;
  longint abort_hi = -1;
  longint ar_run_start = -1;  // first cycle of the gapless AR offers behind the read just taken
  int reads_in_abort;
  bit stream_reads_checked = 1;

  // totals since the counters were last cleared
  longint bags_written;
  longint jobs_recorded;
  longint cause_count[NUM_CAUSES];
  longint sat_total;
  longint bad_desc_jobs;
  longint desc_fetch_jobs;
  longint write_err_jobs;
  longint record_errors;
  longint items_expected;
  longint requests_min;  // requests of the bags that ended good
  longint requests_max;  // requests of every bag that passed validation
  bit counters_exact = 1;
  bit items_exact = 1;
  bit sat_exact = 1;  // ERR_SAT known, also where write errors leave other counters unknown
  longint clamps_min;  // CNT_DQ_CLAMP lies between these
  longint clamps_max;
  bit clamps_known = 1;  // no aborted job, whose pooled terms are unknown
  bit formats_seen;  // a job used the row formats, so their counters are read
  bit packed_seen;  // a job had packed IDs, so ERR_BAD_IDS is read
  bit any_error_job;
  bit any_record;
  vd_cache_expect cache = new();

  function new(vd_row_mem row, vd_axi_mem mem);
    this.row = row;
    rows[0] = row;
    this.mem = mem;
    inter = new(this);
    clear_totals();
  endfunction

  function void clear_totals();
    bags_written  = 0;
    jobs_recorded = 0;
    foreach (cause_count[c]) cause_count[c] = 0;
    sat_total = 0;
    bad_desc_jobs = 0;
    desc_fetch_jobs = 0;
    write_err_jobs = 0;
    record_errors = 0;
    items_expected = 0;
    requests_min = 0;
    requests_max = 0;
    counters_exact = 1;
    items_exact = 1;
    sat_exact = 1;
    clamps_min = 0;
    clamps_max = 0;
    clamps_known = 1;
    any_error_job = 0;
    any_record = 0;
    if (cache != null) cache.clear();
    if (inter != null) inter.clear_totals();
  endfunction

  // A reset drops every job in flight
  function void new_epoch();
    foreach (jobs[i]) if (!jobs[i].record_seen) jobs[i].dropped = 1;
    jobs.delete();
    next_fetch = 0;
    visible = 0;
    abort_lo = -1;
    abort_hi = -1;
    clear_totals();
  endfunction

  // ADMISSION
  function void add_job(vd_job job);
    jobs.push_back(job);
    all_jobs.push_back(job);
    if (job.uses_formats()) formats_seen = 1;
    if (job.is_packed()) packed_seen = 1;
    if (cov != null) cov.on_job_added(job);
    if (job.desc_bad()) return;
    for (int k = 0; k < job.bags(); k++) begin
      int f;
      int table_number;
      vd_table table_desc;
      longint unsigned list[$];
      f = k % job.features;
      table_number = job.fmap_table[f];
      if (table_number >= job.tables) continue;
      table_desc = job.tbl[table_number];
      if (!job.feature_table_ok(f)) continue;
      if (!job.bounds_ok(k)) continue;
      job.bag_ids(k, list);
      foreach (list[j]) begin
        row_site_t site;
        if (locate_row(job, table_desc, list[j], site))
          rows[site.port].row_expect[site.address] = table_desc.beats;
      end
    end
  endfunction

  // Table row of an ID, 0 when the ID reads nothing
  static function bit row_of(vd_table table_desc, longint unsigned id,
                             output longint unsigned row_index);
    if (table_desc.hashed) row_index = vd_ref::hash_row(id, table_desc.seed, table_desc.rows);
    else if (id < table_desc.rows) row_index = id;
    else if (table_desc.policy == POLICY_CLAMP) row_index = table_desc.rows - 1;
    else return 0;
    return 1;
  endfunction

  // Row address of an ID as if its table were on port 0, 0 when the ID reads nothing
  static function bit resolve_row(vd_table table_desc, longint unsigned id,
                                  output longint unsigned address);
    longint unsigned row_index;
    if (!row_of(table_desc, id, row_index)) return 0;
    address = table_desc.row_address(row_index);
    return 1;
  endfunction

  // Port and address of an ID's row under the table's place and the job's port-1 offset
  static function bit locate_row(vd_job job, vd_table table_desc, longint unsigned id,
                                 output row_site_t site);
    if (!row_of(table_desc, id, site.row)) return 0;
    table_desc.locate(site.row, job.row1_offset, site.port, site.address);
    return 1;
  endfunction

  // Outcome of a row read so far, 0 when it was never read
  function byte row_outcome(row_site_t site);
    return rows[site.port].outcome.exists(site.address) ? rows[site.port].outcome[site.address] : 8'd0;
  endfunction

  // AREAS
  static function bit overlaps(longint unsigned lo, longint unsigned hi, longint unsigned area_lo,
                               longint unsigned area_size);
    return lo < area_lo + area_size && hi > area_lo;
  endfunction

  function longint unsigned slot_address(int index);
    return ring_base + 128 * (longint'(index) & ((longint'(1) << ring_log2) - 1));
  endfunction

  function longint unsigned emb_size(vd_job job);
    return longint'(job.samples) * job.stride;
  endfunction

  // Jobs with a good descriptor are searched first, since a broken count can stretch an area
  function int stream_job(int id, longint unsigned lo, longint unsigned hi);
    for (int pass = 0; pass < 2; pass++) begin
      int j;
      j = stream_job_pass(id, lo, hi, pass);
      if (j >= 0) return j;
    end
    return -1;
  endfunction

  function int stream_job_pass(int id, longint unsigned lo, longint unsigned hi, int pass);
    foreach (jobs[j]) begin
      vd_job job = jobs[j];
      if (!job.fetched || (pass == 0 && job.desc_bad())) continue;
      case (id)
        STREAM_CONTROL: begin
          if (overlaps(
                  lo, hi, slot_address(job.index), 128
              ) || overlaps(
                  lo, hi, job.table_addr, 32 * (job.tables == 0 ? 1 : job.tables)
              ) || overlaps(
                  lo, hi, job.fmap_addr, 8 * (job.features == 0 ? 1 : job.features)
              )) begin
            return j;
          end
        end
        STREAM_OFFSETS: begin
          if (overlaps(lo, hi, job.offsets_addr, (job.is_packed() ? 8 : 4) * (job.bags() + 1)))
            return j;
        end
        STREAM_IDS: begin
          if (overlaps(lo, hi, job.ids_addr, job.is_packed() ? job.id_bytes : 8 * job.num_ids))
            return j;
        end
        STREAM_DENSE: if (vd_inter_area::in_dense(job, lo, hi)) return j;
        STREAM_PROJ: if (vd_inter_area::in_weights(job, lo, hi)) return j;
        default: if (overlaps(lo, hi, job.weights_addr, job.num_ids)) return j;
      endcase
    end
    return -1;
  endfunction

  // BUS EVENTS OF THE 256-BIT PORT
  function void on_stream_read(int id, longint unsigned address, int beats, longint cycle);
    longint unsigned lo;
    longint unsigned hi;
    lo = address & ~64'h1F;
    hi = lo + 32 * beats;
    if (id == STREAM_CONTROL) begin
      while (next_fetch < visible && next_fetch < jobs.size() && overlaps(
          lo, hi, slot_address(jobs[next_fetch].index), 128
      )) begin
        jobs[next_fetch].fetched = 1;
        jobs[next_fetch].desc_ar_cycle = cycle;
        jobs[next_fetch].desc_ar_run_cycle = ar_run_start;
        next_fetch++;
      end
    end
    if (id == STREAM_DENSE) inter.on_dense_read(lo, hi, cycle);
    if (abort_hi >= 0 && cycle > abort_hi && cycle < abort_done_cycle()) begin
      reads_in_abort++;
      vd_log::check(reads_in_abort <= 6, $sformatf(
                    "256-bit read %0d at 0x%0h issued during an abort", reads_in_abort, address));
    end
    if (!stream_reads_checked) return;
    for (int b = 0; b < beats; b++) begin
      int j;
      j = stream_job(id, lo + 32 * b, lo + 32 * b + 32);
      if (j < 0) begin
        vd_log::error($sformatf(
                      "256-bit read ID %0d at 0x%0h (beat %0d of %0d) outside its stream",
                      id,
                      address,
                      b,
                      beats
                      ));
        break;
      end
      if (id != STREAM_CONTROL && jobs[j].desc_bad()) begin
        vd_log::error($sformatf(
                      "stream read ID %0d at 0x%0h for job %0d with a bad descriptor",
                      id,
                      address,
                      jobs[j].index
                      ));
        break;
      end
      if (id == STREAM_WEIGHTS && !has_weighted_table(jobs[j])) begin
        vd_log::error($sformatf(
                      "weight read at 0x%0h for job %0d, which has no weighted-sum table",
                      address,
                      jobs[j].index
                      ));
        break;
      end
    end
  endfunction

  static function bit has_weighted_table(vd_job job);
    foreach (job.tbl[t]) if (job.tbl[t].mode == MODE_WEIGHTED) return 1;
    return 0;
  endfunction

  longint abort_done_at = -1;
  function longint abort_done_cycle();
    return abort_done_at < 0 ? 64'h7FFF_FFFF_FFFF_FFFF : abort_done_at;
  endfunction

  function void on_stream_beat(int id, longint unsigned block, bit [1:0] resp, longint cycle);
    longint unsigned lo;
    lo = block << 5;
    if (id != STREAM_CONTROL) return;
    for (int j = jobs.size() - 1; j >= 0; j--) begin
      vd_job job = jobs[j];
      if (!job.fetched || job.record_seen) continue;
      if (overlaps(lo, lo + 32, slot_address(job.index), 128)) begin
        job.desc_r_cycle = cycle;
        if (resp != RESP_OKAY) job.desc_err = 1;
        return;
      end
      if (overlaps(
              lo, lo + 32, job.table_addr, 32 * job.tables
          ) || overlaps(
              lo, lo + 32, job.fmap_addr, 8 * job.features
          )) begin
        if (resp != RESP_OKAY) job.table_err = 1;
        return;
      end
    end
  endfunction

  function vd_job write_job(int id, longint unsigned lo, longint unsigned hi);
    for (int pass = 0; pass < 2; pass++) begin
      vd_job job;
      job = write_job_pass(id, lo, hi, pass);
      if (job != null) return job;
    end
    return null;
  endfunction

  function vd_job write_job_pass(int id, longint unsigned lo, longint unsigned hi, int pass);
    foreach (jobs[j]) begin
      vd_job job = jobs[j];
      if (!job.fetched || (pass == 0 && job.desc_bad())) continue;
      case (id)
        WRITE_EMBEDDING: if (overlaps(lo, hi, job.emb_addr, emb_size(job))) return job;
        WRITE_STATUS: if (overlaps(lo, hi, job.status_addr, 4 * job.bags())) return job;
        WRITE_INTER: if (vd_inter_area::in_output(job, lo, hi)) return job;
        default: if (overlaps(lo, hi, job.record_addr & ~64'h1F, 32)) return job;
      endcase
    end
    return null;
  endfunction

  function void on_write_aw(int id, longint unsigned address, int beats, longint cycle,
                            longint offer_cycle);
    vd_job job;
    longint unsigned lo;
    lo  = address & ~64'h1F;
    job = write_job(id, lo, lo + 32 * beats);
    if (job == null) begin
      vd_log::error(
          $sformatf(
          "256-bit write ID %0d at 0x%0h (%0d beats) outside every output area", id, address, beats
          ));
      return;
    end
    if (id == WRITE_RECORD) begin
      vd_log::check(
          job.writes_open == 0, $sformatf(
          "job %0d: record written with %0d writes still unanswered", job.index, job.writes_open));
      foreach (jobs[j]) begin
        if (jobs[j] == job) break;
        if (jobs[j].fetched && !jobs[j].desc_err && !jobs[j].dropped) begin
          vd_log::check(jobs[j].record_aw_cycle >= 0, $sformatf(
                        "job %0d: record written before job %0d's record", job.index, jobs[j].index
                        ));
        end
      end
      vd_log::check(job.record_aw_cycle < 0, $sformatf("job %0d: second record", job.index));
      job.record_aw_cycle = cycle;
      job.record_offer_cycle = offer_cycle;
    end else begin
      if (id == WRITE_INTER) inter.on_write(lo, beats, cycle);
      vd_log::check(job.record_aw_cycle < 0, $sformatf(
                    "job %0d: output write at 0x%0h after its record", job.index, address));
      job.writes_open++;
      job.writes_total++;
    end
  endfunction

  function void on_write_first_beat(int id, longint unsigned address, longint cycle);
    vd_job job;
    if (id != WRITE_RECORD) return;
    job = write_job(id, address & ~64'h1F, (address & ~64'h1F) + 32);
    if (job != null && job.record_w_cycle < 0) job.record_w_cycle = cycle;
  endfunction

  function void on_write_data(int id, longint unsigned address, bit [31:0] strb, longint cycle);
  endfunction

  function void on_write_b(int id, longint unsigned address, int beats, bit [1:0] resp,
                           longint cycle);
    vd_job job;
    longint unsigned lo;
    lo  = address & ~64'h1F;
    job = write_job(id, lo, lo + 32 * beats);
    if (job == null) return;
    if (id == WRITE_RECORD) begin
      if (cov != null) cov.on_completion(cycle);
      job.record_b_cycle = cycle;
      job.record_seen = 1;
      if (resp != RESP_OKAY) job.record_err = 1;
    end else begin
      job.writes_open--;
      job.last_b_cycle = cycle;
      if (resp != RESP_OKAY) job.write_err = 1;
    end
  endfunction

  // Jobs finished from the host's view: a record, or a descriptor that could not be read
  function int finished_count();
    int count = 0;
    foreach (jobs[j]) if (jobs[j].record_seen || (jobs[j].fetched && jobs[j].desc_err)) count++;
    return count;
  endfunction

  // BLOCK OUTCOMES OF THE STREAMS
  function byte block_state(longint unsigned address);
    longint unsigned block;
    block = address >> 5;
    return mem.read_seen.exists(block) ? mem.read_seen[block] : 8'd0;
  endfunction

  static function byte combine_bounds(byte low, byte high);
    if (low == 2 || high == 2) return 2;
    if (low == 0 || high == 0) return 0;
    if (low == 3 || high == 3) return 3;
    return 1;
  endfunction

  // EXPECTED BAG
  function vd_bag_result evaluate_bag(vd_job job, int k, bit quiet);
    vd_bag_result result = new();
    int f;
    int table_number;
    int beats_out;
    bit bad_table;
    vd_table table_desc;
    byte offset_state;
    int lo;
    int hi;
    int count;
    int acc[];
    bit first;

    f = k % job.features;
    table_number = job.fmap_table[f];
    beats_out = job.fmap_beats[f];
    result.embedding = new[64 * beats_out];
    foreach (result.embedding[i]) result.embedding[i] = 0;
    result.good_possible = 1;
    result.saturated = 0;
    bad_table = !job.feature_table_ok(f);
    if (table_number < job.tables) table_desc = job.tbl[table_number];

    // offsets
    // 2 when a bound's beat only failed, 3 when one was answered both ways
    offset_state = bounds_state(job, k);
    if (offset_state == 0) result.unread = 1;
    lo = job.offsets[k];
    hi = job.offsets[k+1];
    if (offset_state == 2) begin
      result.good_possible = 0;
      // BAD_TABLE comes first and hides the offset error
      if (bad_table) result.must = 1 << CAUSE_BAD_TABLE;
      else result.must = 1 << CAUSE_FETCH;
      return result;
    end
    if (bad_table) result.must[CAUSE_BAD_TABLE] = 1;
    if (job.is_packed()) begin
      int cause;
      cause = job.packed_bounds(k);
      if (cause >= 0) result.must[cause] = 1;
    end else if (hi < lo || hi > job.num_ids) result.must[CAUSE_BAD_OFFSETS] = 1;
    else if (hi - lo > MAX_BAG) result.must[CAUSE_BAD_LEN] = 1;
    if (offset_state == 3) begin
      // An offset beat answered both ways allows FETCH or the normal outcome
      result.may = result.must | (1 << CAUSE_FETCH);
      if (result.must != 0) begin
        result.must = 0;
        result.good_possible = 0;
        return result;
      end
      result.must = 0;
    end
    if (result.must != 0) begin
      result.good_possible = 0;
      return result;
    end
    if (job.is_packed()) return evaluate_packed_items(job, k, table_desc, offset_state, result);

    // with FETCH possible, the IDs below decide the rest

    // contributions
    count = hi - lo;
    acc   = new[64 * beats_out];
    foreach (acc[i]) acc[i] = 0;
    first = 1;
    for (int i = lo; i < hi; i++) begin
      byte id_state;
      byte weight_state;
      id_state = block_state(job.ids_addr + 8 * i);
      weight_state = (table_desc.mode == MODE_WEIGHTED) ? block_state(job.weights_addr + i) : 8'd1;
      contribute(result, job, table_desc, job.ids[i], job.weights[i], id_state, weight_state,
                 offset_state, first, acc);
    end
    finish_bag(job, k, table_desc, count, acc, result);
    return result;
  endfunction

  // One item that may read a row: its ID and weight beats, its row's outcomes and header, and
  // its terms in the accumulator
  function void contribute(vd_bag_result result, vd_job job, vd_table table_desc,
                           longint unsigned id, byte weight, byte id_state, byte weight_state,
                           byte offset_state, inout bit first, inout int acc[]);
    bit maybe;
    row_site_t site;
    byte row_data[];
    bit sure;
    int clamps;
    longint high;
    longint low;
    longint weighted;
    if (id_state == 0 || weight_state == 0) result.unread = 1;
    if (id_state == 2 || weight_state == 2) begin
      result.must[CAUSE_FETCH] = 1;
      result.good_possible = 0;
      return;
    end
    maybe = (id_state != 1 || weight_state != 1);
    if ((id_state | weight_state) & 2) result.may[CAUSE_FETCH] = 1;
    if (!locate_row(job, table_desc, id, site)) begin
      if (table_desc.policy == POLICY_ERROR) begin
        if (maybe) result.may[CAUSE_RANGE] = 1;
        else begin
          result.must[CAUSE_RANGE] = 1;
          result.good_possible = 0;
        end
        return;
      end
      row_data = new[64 * table_desc.beats];
      foreach (row_data[j]) row_data[j] = 0;
      sure = !maybe;
    end else begin
      byte state;
      state = row_outcome(site);
      if (state == 0) result.unread = 1;
      if (state & OUTCOME_ERR) begin
        if (state == OUTCOME_ERR && !maybe) result.must[CAUSE_ROW_ERR] = 1;
        else result.may[CAUSE_ROW_ERR] = 1;
      end
      if (state & OUTCOME_TIMEOUT) begin
        if (state == OUTCOME_TIMEOUT && !maybe) result.must[CAUSE_ROW_TIMEOUT] = 1;
        else result.may[CAUSE_ROW_TIMEOUT] = 1;
      end
      if (!(state & OUTCOME_GOOD) && !maybe) result.good_possible = 0;
      vd_ref::row_bytes(site.address, table_desc.beats, row_data, site.port);
      sure = !maybe && state == OUTCOME_GOOD;

      // A good read of a non-finite header flags the contribution and pools nothing
      if (vd_ref::row_flagged(table_desc.format, row_data)) begin
        if (state & OUTCOME_GOOD) begin
          if (sure) result.must[CAUSE_ROW_QPARAM] = 1;
          else result.may[CAUSE_ROW_QPARAM] = 1;
        end
        if (!maybe) result.good_possible = 0;
        return;
      end
    end
    high = vd_ref::clamped_high;
    low = vd_ref::clamped_low;
    weighted = vd_ref::clamped_weighted;
    clamps = vd_ref::accumulate_row(table_desc.format, table_desc.frac, table_desc.mode, row_data,
                                    weight, first, acc);
    result.clamp_kinds |= {
      vd_ref::clamped_weighted != weighted, vd_ref::clamped_low != low, vd_ref::clamped_high != high
    };
    if (sure && offset_state == 1) result.clamps_min += clamps;
    result.clamps_max += clamps;
    first = 0;
  endfunction

  function void finish_bag(vd_job job, int k, vd_table table_desc, int count, int acc[],
                           vd_bag_result result);
    int lanes[];
    if (result.must != 0) result.good_possible = 0;
    if (result.good_possible) begin
      vd_ref::readout(acc, table_desc.format, job.feature_elems(k % job.features), lanes);
      vd_ref::requant(lanes, table_desc.mode, table_desc.mult, table_desc.shift, count,
                      result.embedding, result.saturated);
    end
  endfunction

  // PACKED BAGS
  // The range is decoded from the job's bytes with each byte's beat state. A beat answered
  // both ways gives two decodings, with the beat good and with it failed, and the bag may show
  // either outcome.
  function void packed_decode(vd_job job, int k, output vd_packed_outcome with_data,
                              output vd_packed_outcome with_error, output bit ambiguous,
                              output bit unread);
    byte code[];
    byte state_data[];
    byte state_error[];
    int count;
    job.range_bytes(k, code);
    state_data = new[code.size()];
    state_error = new[code.size()];
    ambiguous = 0;
    unread = 0;
    foreach (code[i]) begin
      byte state;
      state = block_state(job.ids_addr + job.byte_offsets[k] + i);
      if (state == 0) unread = 1;
      if (state == 3) ambiguous = 1;
      state_data[i]  = state == 3 ? 8'd1 : state;
      state_error[i] = state == 3 ? 8'd2 : state;
    end
    count = job.offsets[k+1] - job.offsets[k];
    with_data = vd_ref::decode_packed(code, state_data, count);
    with_error = ambiguous ? vd_ref::decode_packed(code, state_error, count) : with_data;
  endfunction

  function vd_bag_result evaluate_packed_items(vd_job job, int k, vd_table table_desc,
                                               byte offset_state, vd_bag_result checked);
    vd_packed_outcome with_data;
    vd_packed_outcome with_error;
    vd_bag_result first_result;
    vd_bag_result second_result;
    bit ambiguous;
    bit unread;
    packed_decode(job, k, with_data, with_error, ambiguous, unread);
    first_result = new checked;
    pool_packed(job, k, table_desc, offset_state, with_data, first_result);
    first_result.unread |= unread;
    first_result.outcome = with_data;
    if (!ambiguous) return first_result;
    second_result = new checked;
    pool_packed(job, k, table_desc, offset_state, with_error, second_result);
    return merge_results(first_result, second_result);
  endfunction

  function void pool_packed(vd_job job, int k, vd_table table_desc, byte offset_state,
                            vd_packed_outcome outcome, vd_bag_result result);
    int count;
    int acc[];
    bit first;
    count = job.offsets[k+1] - job.offsets[k];
    acc = new[64 * job.fmap_beats[k%job.features]];
    foreach (acc[i]) acc[i] = 0;
    first = 1;
    for (int j = 0; j < count; j++) begin
      int i;
      byte weight_state;
      i = job.offsets[k] + j;
      weight_state = (table_desc.mode == MODE_WEIGHTED) ? block_state(job.weights_addr + i) : 8'd1;

      // A flagged item reads no row, and its weight's beat still counts
      if (outcome.flagged >= 0 && j >= outcome.flagged) begin
        result.must[outcome.cause] = 1;
        result.good_possible = 0;
        if (weight_state == 2) result.must[CAUSE_FETCH] = 1;
        if (weight_state == 3) result.may[CAUSE_FETCH] = 1;
        continue;
      end
      contribute(result, job, table_desc, outcome.ids[j], job.weights[i], 8'd1, weight_state,
                 offset_state, first, acc);
    end
    finish_bag(job, k, table_desc, count, acc, result);
  endfunction

  // Outcomes either of two results allows
  static function vd_bag_result merge_results(vd_bag_result one, vd_bag_result other);
    vd_bag_result merged;
    merged = new one;
    merged.must = one.must & other.must;
    merged.may = one.may | other.may | (one.must ^ other.must);
    merged.good_possible = one.good_possible || other.good_possible;
    merged.unread = one.unread || other.unread;
    if (!one.good_possible && other.good_possible) begin
      merged.embedding = other.embedding;
      merged.saturated = other.saturated;
    end
    merged.clamps_min = one.clamps_min < other.clamps_min ? one.clamps_min : other.clamps_min;
    merged.clamps_max = one.clamps_max > other.clamps_max ? one.clamps_max : other.clamps_max;
    merged.clamp_kinds = one.clamp_kinds | other.clamp_kinds;
    return merged;
  endfunction

  // State of the two bounds of bag k, offsets or pairs
  function byte bounds_state(vd_job job, int k);
    int size;
    size = job.is_packed() ? 8 : 4;
    return combine_bounds(block_state(job.offsets_addr + size * k),
                          block_state(job.offsets_addr + size * (k + 1)));
  endfunction

  // Each item's ID and the state of its ID: 1 read, 2 failed or flagged, 3 either, 0 unread
  function void item_states(vd_job job, int k, output longint unsigned ids[$],
                            output byte states[$]);
    vd_packed_outcome with_data;
    vd_packed_outcome with_error;
    bit ambiguous;
    bit unread;
    ids.delete();
    states.delete();
    if (!job.is_packed()) begin
      for (int i = job.offsets[k]; i < job.offsets[k+1]; i++) begin
        ids.push_back(job.ids[i]);
        states.push_back(block_state(job.ids_addr + 8 * i));
      end
      return;
    end
    packed_decode(job, k, with_data, with_error, ambiguous, unread);
    for (int j = 0; j < job.offsets[k+1] - job.offsets[k]; j++) begin
      bit issued;
      bit issued_too;
      issued = with_data.flagged < 0 || j < with_data.flagged;
      issued_too = with_error.flagged < 0 || j < with_error.flagged;
      ids.push_back(j < with_data.ids.size() ? with_data.ids[j] : 64'd0);
      if (issued && issued_too) states.push_back(unread ? 8'd0 : 8'd1);
      else if (!issued && !issued_too) states.push_back(8'd2);
      else states.push_back(8'd3);
    end
  endfunction

  // Inputs of a bag for a failure message
  function string describe_bag(vd_job job, int k);
    string text;
    int table_number;
    vd_table table_desc;
    longint unsigned item_ids[$];
    byte item_state[$];
    int size;
    size = job.is_packed() ? 8 : 4;
    table_number = job.fmap_table[k%job.features];
    text = $sformatf(
        "offsets %0d to %0d (blocks %0d %0d)",
        job.offsets[k],
        job.offsets[k+1],
        block_state(
            job.offsets_addr + size * k
        ),
        block_state(
            job.offsets_addr + size * (k + 1)
        )
    );
    if (job.is_packed()) text = {text, " ", describe_range(job, k)};
    if (table_number >= job.tables) return {text, ", table number out of range"};
    table_desc = job.tbl[table_number];
    text = {text, ", table ", table_desc.describe()};
    if (job.offsets[k+1] < job.offsets[k] || job.offsets[k+1] > job.num_ids) return text;
    if (job.is_packed() && job.byte_offsets[k+1] < job.byte_offsets[k]) return text;
    item_states(job, k, item_ids, item_state);
    foreach (item_ids[j]) begin
      row_site_t site;
      string row_text;
      int i;
      if (j >= 24) break;
      i = job.offsets[k] + j;
      if (locate_row(job, table_desc, item_ids[j], site)) begin
        row_text = $sformatf("row %0d on port %0d at 0x%0h outcome %0d", site.row, site.port,
                             site.address, row_outcome(site));
      end else row_text = "no read";
      text = {
        text,
        $sformatf(
            "; ID %0d 0x%0h block %0d weight block %0d %s",
            i,
            item_ids[j],
            item_state[j],
            block_state(
                job.weights_addr + i
            ),
            row_text
        )
      };
    end
    return text;
  endfunction

  // Byte offsets, bytes and beat states of a packed range
  function string describe_range(vd_job job, int k);
    string text;
    byte code[];
    text = $sformatf("bytes %0d to %0d of %0d:", job.byte_offsets[k], job.byte_offsets[k+1],
                     job.id_bytes);
    job.range_bytes(k, code);
    foreach (code[i]) begin
      if (i >= 64) begin
        text = {text, " ..."};
        break;
      end
      text = {
        text,
        $sformatf(" %02h/%0d", code[i], block_state(job.ids_addr + job.byte_offsets[k] + i))
      };
    end
    return text;
  endfunction

  // CHECK ONE JOB
  function void check_job(vd_job job, bit full = 1);
    bit [31:0] record[8];
    bit record_ok;
    int result;
    int expected_result;
    int bad_bags;
    longint saturated;
    bit aborted;
    bit abort_possible;
    string name;

    name = $sformatf("job %0d", job.index);
    job.checked = 1;
    if (job.dropped) return;
    vd_log::check(job.fetched, $sformatf("%s: descriptor never fetched", name));
    if (!job.fetched) return;
    if (job.desc_err) begin
      vd_log::check(!job.record_seen && job.writes_total == 0, $sformatf(
                    "%s: descriptor read failed but the job wrote", name));
      desc_fetch_jobs++;
      jobs_recorded++;  // CNT_JOBS counts a job whose descriptor read failed
      any_error_job = 1;
      return;
    end
    vd_log::check(job.record_seen, $sformatf("%s: no status record", name));
    if (!job.record_seen) return;
    jobs_recorded++;
    any_record = 1;

    // The record is in memory unless its write was answered with an error
    record_ok  = !job.record_err;
    if (job.record_err) record_errors++;
    for (int i = 0; i < 8; i++) begin
      record[i] = mem.read32((job.record_addr & ~64'h1F) + 4 * i);
      if (record_ok) begin
        vd_log::check(mem.written((job.record_addr & ~64'h1F) + 4 * i) && mem.written(
                      (job.record_addr & ~64'h1F) + 4 * i + 3), $sformatf(
                      "%s: record word %0d not written", name, i));
      end
    end
    result = record[1][7:0];
    if (record_ok && cov != null) cov.on_result(result);
    if (record_ok) begin
      vd_log::check_eq({name, " record tag"}, record[0], job.tag);
      vd_log::check_eq({name, " record ring_index"}, record[6], {16'd0, 16'(job.index)});
      vd_log::check_eq({name, " record reserved"}, record[7], 0);
      vd_log::check_eq({name, " record result bits 31:9"}, record[1][31:9], 0);
      inter.check_record_flag(job, record[1]);
      check_cycles(job, record[5]);
    end

    // abort window, in which only jobs fetched before the abort completed can be aborted
    aborted = 0;
    abort_possible = 0;
    if (abort_lo >= 0 && job.desc_ar_cycle < abort_done_cycle() &&
        job.record_aw_cycle >= abort_lo) begin
      if (job.record_aw_cycle > abort_hi) aborted = 1;
      else abort_possible = 1;
    end
    if (aborted || (abort_possible && (!record_ok || result == RESULT_ABORTED))) begin
      if (record_ok) begin
        vd_log::check_eq($sformatf(
                         "%s record result (record issued at %0d, abort %0d to %0d)",
                         name,
                         job.record_aw_cycle,
                         abort_lo,
                         abort_hi
                         ), result, RESULT_ABORTED);
        vd_log::check(record[2] <= job.bags(), $sformatf(
                      "%s: aborted record counts %0d bags", name, record[2]));
        bags_written += record[2];
      end
      inter.samples_exact = 0;
      counters_exact = 0;
      sat_exact = 0;
      items_exact = 0;
      clamps_known = 0;
      any_error_job = 1;
      return;
    end

    if (job.table_err) begin
      if (record_ok) begin
        vd_log::check(result == RESULT_DESC_FETCH || (job.desc_bad() && result == RESULT_BAD_DESC),
                      $sformatf("%s: result %0d, expected DESC_FETCH", name, result));
        check_empty_record(job, record, name);
        desc_fetch_jobs += (result == RESULT_DESC_FETCH);
        bad_desc_jobs += (result == RESULT_BAD_DESC);
      end else counters_exact = 0;
      any_error_job = 1;
      return;
    end
    if (job.desc_bad()) begin
      if (record_ok) begin
        vd_log::check_eq({name, " record result (bad descriptor)"}, result, RESULT_BAD_DESC);
        check_empty_record(job, record, name);
      end
      bad_desc_jobs++;
      any_error_job = 1;
      return;
    end

    // bags
    bags_written += job.bags();
    if (job.write_err) begin
      inter.samples_exact = 0;
      write_err_jobs++;
      any_error_job  = 1;
      counters_exact = 0;
      add_write_err_sat(job);
      if (record_ok) begin
        vd_log::check_eq({name, " record result"}, result, RESULT_WRITE_ERR);
        vd_log::check_eq({name, " record bags"}, record[2], job.bags());
      end
      return;
    end
    bad_bags  = 0;
    saturated = 0;
    for (int k = 0; k < job.bags(); k++) begin
      bit [31:0] word;
      bit bad;
      word = check_bag(job, k, full);
      job.status_words.push_back(word);
      bad = word[NUM_CAUSES-1:0] != 0;
      bad_bags += bad;
      saturated += word[31:16];
      for (int c = 0; c < NUM_CAUSES; c++) cause_count[c] += word[c];
    end
    job.evaluated = 1;
    sat_total += saturated;
    if (cov != null) cov.on_job_done(job);
    if (full) inter.check_job(job);
    if (!record_ok) return;
    expected_result = bad_bags != 0 ? RESULT_BAGS_BAD : RESULT_OK;
    vd_log::check_eq({name, " record result"}, result, expected_result);
    vd_log::check_eq({name, " record bags"}, record[2], job.bags());
    vd_log::check_eq({name, " record bad_bags"}, record[3], bad_bags);
    vd_log::check_eq({name, " record sat"}, record[4], saturated);
  endfunction

  // A write error hides the status words, so the saturated lanes come from the model
  // where every bag's outcome is certain
  function void add_write_err_sat(vd_job job);
    for (int k = 0; k < job.bags(); k++) begin
      vd_bag_result expected;
      expected = evaluate_bag(job, k, 1);
      clamps_min += expected.clamps_min;
      clamps_max += expected.clamps_max;
      if (expected.may != 0 || (expected.must == 0 && !expected.good_possible)) sat_exact = 0;
      else if (expected.must == 0) sat_total += expected.saturated;
    end
  endfunction

  function void check_empty_record(vd_job job, bit [31:0] record[8], string name);
    vd_log::check_eq({name, " record bags"}, record[2], 0);
    vd_log::check_eq({name, " record bad_bags"}, record[3], 0);
    vd_log::check_eq({name, " record sat"}, record[4], 0);
    vd_log::check(job.writes_total == 0, $sformatf(
                  "%s: %0d output writes for a job without bags", name, job.writes_total));
  endfunction

  function void check_cycles(vd_job job, bit [31:0] cycles);
    longint low;
    longint high;
    longint write_start;

    // The record's data is fixed before it is offered, and it may then wait behind other
    // writes, so the count can end as early as the job's last B response
    write_start = job.record_offer_cycle >= 0 ? job.record_offer_cycle : job.record_aw_cycle;
    if (job.last_b_cycle >= 0 && job.last_b_cycle < write_start) write_start = job.last_b_cycle;
    if (job.record_w_cycle >= 0 && job.record_w_cycle < write_start)
      write_start = job.record_w_cycle;
    low = write_start - (job.desc_r_cycle >= 0 ? job.desc_r_cycle : job.desc_ar_cycle) - 16;

    // The job is launched when its descriptor read is requested, which can be before the read
    // arbiter offers it, so the bound starts with the gapless AR offers that end in that read.
    high = job.record_b_cycle - (job.desc_ar_run_cycle >= 0 ? job.desc_ar_run_cycle :
                                 job.desc_ar_cycle) + 16;
    vd_log::check(longint'(cycles) >= low && longint'(cycles) <= high, $sformatf(
                  "job %0d: record cycles %0d outside %0d to %0d (descriptor AR %0d R %0d, record offered %0d AW %0d W %0d B %0d)",
                  job.index,
                  cycles,
                  low,
                  high,
                  job.desc_ar_cycle,
                  job.desc_r_cycle,
                  job.record_offer_cycle,
                  job.record_aw_cycle,
                  job.record_w_cycle,
                  job.record_b_cycle
                  ));
  endfunction

  // One bag: the status word against the allowed causes, and the embedding
  function bit [31:0] check_bag(vd_job job, int k, bit full);
    vd_bag_result expected;
    bit [31:0] word;
    bit [NUM_CAUSES-1:0] causes;
    longint unsigned status_address;
    longint unsigned emb_address;
    int s;
    int f;
    string name;

    s = k / job.features;
    f = k % job.features;
    name = $sformatf("job %0d bag %0d (sample %0d feature %0d)", job.index, k, s, f);
    status_address = job.status_addr + 4 * k;
    emb_address = job.emb_addr + longint'(s) * job.stride + job.fmap_offset[f];
    word = mem.read32(status_address);
    vd_log::check(mem.written(status_address) && mem.written(status_address + 3), $sformatf(
                  "%s: status word not written", name));
    expected = evaluate_bag(job, k, 0);
    clamps_min += expected.clamps_min;
    clamps_max += expected.clamps_max;
    causes = word[NUM_CAUSES-1:0];
    vd_log::checks++;
    if ((causes & expected.must) != expected.must || (causes & ~(expected.must | expected.may)) != 0 ||
        (!expected.good_possible && causes == 0)) begin
      vd_log::error($sformatf(
                    "%s: status 0x%0h, causes must 0x%0h may 0x%0h%s; %s",
                    name,
                    word,
                    expected.must,
                    expected.may,
                    expected.good_possible ? "" : " nonzero",
                    describe_bag(
                        job, k
                    )
                    ));
    end
    vd_log::check_eq({name, " status reserved bits"}, word[15:NUM_CAUSES], 0);
    if (causes[2:0] != 0) begin
      vd_log::check(causes[CAUSE_ROW_QPARAM:CAUSE_RANGE] == 0, $sformatf(
                    "%s: status 0x%0h mixes validation and later causes", name, word));
      vd_log::check(!causes[CAUSE_BAD_IDS] || causes[2:0] == 1 << CAUSE_BAD_TABLE, $sformatf(
                    "%s: status 0x%0h has BAD_IDS with BAD_OFFSETS or BAD_LEN", name, word));
    end
    vd_log::check(!(causes[CAUSE_BAD_OFFSETS] && causes[CAUSE_BAD_LEN]), $sformatf(
                  "%s: status 0x%0h has both BAD_OFFSETS and BAD_LEN", name, word));
    if (cov != null) cov.on_bag(job, k, word, expected);
    if (causes == 0) begin
      vd_log::check(!expected.unread, $sformatf(
                    "%s: good, but an input it needs was never read", name));
      vd_log::check_eq({name, " sat"}, word[31:16], expected.saturated);
    end else begin
      vd_log::check_eq({name, " sat of a bad bag"}, word[31:16], 0);
    end
    if (!full) return word;
    for (int i = 0; i < expected.embedding.size(); i++) begin
      byte got;
      byte want;
      got  = mem.read_byte(emb_address + i);
      want = (causes == 0) ? expected.embedding[i] : 8'sd0;
      if (got != want || !mem.written(emb_address + i)) begin
        vd_log::error($sformatf(
                      "%s: embedding byte %0d at 0x%0h is 0x%0h%s, expected 0x%0h",
                      name,
                      i,
                      emb_address + i,
                      got,
                      mem.written(
                          emb_address + i
                      ) ? "" : " (not written)",
                      want
                      ));
        break;
      end
    end
    vd_log::checks++;
    return word;
  endfunction

  // Expected row requests and items of a finished good job, for the counters
  function void note_abort();
    cache.mark_abort(jobs.size());
  endfunction

  function void count_requests(vd_job job);
    int requests;
    longint unsigned list[$];
    cache.add_job(this, job);
    if (!job.evaluated) begin
      // write errors and aborts leave the items of a job unknown
      if (job.fetched && !job.dropped && !job.desc_err && !job.desc_bad() && !job.table_err) begin
        items_exact = 0;
      end
      return;
    end
    for (int k = 0; k < job.bags(); k++) begin
      int f;
      int table_number;
      vd_table table_desc;
      f = k % job.features;
      table_number = job.fmap_table[f];
      if (table_number >= job.tables) continue;
      table_desc = job.tbl[table_number];
      if (!job.feature_table_ok(f)) continue;
      if (!job.bounds_ok(k)) continue;
      items_expected += job.offsets[k+1] - job.offsets[k];
      requests = 0;
      job.bag_ids(k, list);
      foreach (list[j]) begin
        longint unsigned row_index;
        if (row_of(table_desc, list[j], row_index)) requests++;
      end
      requests_max += requests;
      if (job.status_words.size() > k && job.status_words[k][NUM_CAUSES-1:0] == 0) begin
        requests_min += requests;
      end
    end
  endfunction

  // Every byte the engine wrote lies in an output area of a job
  function void check_areas();
    bit [31:0] allowed[longint unsigned];
    int reported;
    foreach (all_jobs[j]) begin
      vd_job job = all_jobs[j];
      if (!job.fetched) continue;
      allow(allowed, job.record_addr & ~64'h1F, 32);
      if (job.desc_bad() && !job.dropped) continue;
      for (int k = 0; k < job.bags(); k++) begin
        int s;
        int f;
        s = k / job.features;
        f = k % job.features;
        if (f >= job.fmap_beats.size()) continue;
        allow(allowed, job.status_addr + 4 * k, 4);
        allow(allowed, job.emb_addr + longint'(s) * job.stride + job.fmap_offset[f],
              64 * job.fmap_beats[f]);
      end
      allow(allowed, job.inter_addr, vd_inter_area::output_size(job));
    end
    reported = 0;
    foreach (mem.dut_mask[block]) begin
      bit [31:0] extra;
      extra = mem.dut_mask[block] & ~(allowed.exists(block) ? allowed[block] : 32'd0);
      vd_log::checks++;
      if (extra != 0 && reported < 8) begin
        reported++;
        vd_log::error(
            $sformatf(
            "bytes written outside every output: block 0x%0h mask 0x%08h", block << 5, extra));
      end
    end
  endfunction

  static function void allow(ref bit [31:0] allowed[longint unsigned],
                             input longint unsigned address, input longint unsigned size);
    for (longint unsigned a = address; a < address + size; a++) begin
      if (!allowed.exists(a >> 5)) allowed[a>>5] = 0;
      allowed[a>>5][a[4:0]] = 1;
    end
  endfunction
endclass
