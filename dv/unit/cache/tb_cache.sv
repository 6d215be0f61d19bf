// Unit testbench for the hot-row cache.
`include "vd_defines.vh"

module tb_cache #(
    parameter CACHE_KB = 256
);

  localparam WAY_BEATS = CACHE_KB * 4;
  localparam WATCHDOG_CYCLES = 3_000_000;
  localparam ENTRIES = 64;
  localparam IDLE_LIMIT = 200;

  // REQUEST STATES
  localparam REQ_QUEUED = 0;
  localparam REQ_SENT = 1;
  localparam REQ_HIT = 2;
  localparam REQ_MISS = 3;
  localparam REQ_DROPPED = 4;

  // DUT SIGNALS
  reg                      clk;
  reg                      rst_n;
  reg                      abort;
  wire                     idle;
  reg                      tbl_wr_valid;
  reg                      tbl_wr_bank;
  reg  [              5:0] tbl_wr_index;
  reg  [     `VD_TD_W-1:0] tbl_wr_data;
  reg  [   `VD_ROW1_W-1:0] tbl_wr_row1;
  reg                      cj_valid;
  reg                      cj_bank;
  reg                      cj_keep;
  reg                      rq_valid;
  wire                     rq_ready;
  reg  [   `VD_SLOT_W-1:0] rq_slot;
  reg  [    `VD_GEN_W-1:0] rq_gen;
  reg                      rq_bank;
  reg  [    `VD_TBL_W-1:0] rq_table;
  reg  [    `VD_ROW_W-1:0] rq_row;
  reg  [   `VD_ADDR_W-1:0] rq_addr;
  reg                      rq_port;
  reg  [  `VD_BEATS_W-1:0] rq_beats;
  reg  [    `VD_WGT_W-1:0] rq_weight;
  reg  [   `VD_MODE_W-1:0] rq_mode;
  reg  [    `VD_FMT_W-1:0] rq_fmt;
  reg  [   `VD_FRAC_W-1:0] rq_frac;
  reg  [    `VD_SET_W-1:0] rq_set;
  wire                     mq_valid;
  reg                      mq_ready;
  wire [   `VD_SLOT_W-1:0] mq_slot;
  wire [    `VD_GEN_W-1:0] mq_gen;
  wire                     mq_bank;
  wire [    `VD_TBL_W-1:0] mq_table;
  wire [    `VD_ROW_W-1:0] mq_row;
  wire [   `VD_ADDR_W-1:0] mq_addr;
  wire                     mq_port;
  wire [  `VD_BEATS_W-1:0] mq_beats;
  wire [    `VD_WGT_W-1:0] mq_weight;
  wire [   `VD_MODE_W-1:0] mq_mode;
  wire [    `VD_FMT_W-1:0] mq_fmt;
  wire [   `VD_FRAC_W-1:0] mq_frac;
  wire [    `VD_SET_W-1:0] mq_set;
  wire                     mq_fill;
  wire [   `VD_FCTX_W-1:0] mq_fctx;
  wire                     mq_epoch;
  reg                      fb_valid;
  reg  [  `VD_ENTRY_W-1:0] fb_entry;
  reg  [   `VD_BEAT_W-1:0] fb_beat;
  reg  [`VD_ROWDATA_W-1:0] fb_data;
  reg                      fb_err;
  reg                      fb_last;
  reg  [   `VD_FCTX_W-1:0] fb_fctx;
  reg                      fx_valid;
  reg  [  `VD_ENTRY_W-1:0] fx_entry;
  wire                     hb_valid;
  reg                      hb_ready;
  wire [   `VD_SLOT_W-1:0] hb_slot;
  wire [    `VD_GEN_W-1:0] hb_gen;
  wire [   `VD_BEAT_W-1:0] hb_beat;
  wire [`VD_ROWDATA_W-1:0] hb_data;
  wire [    `VD_WGT_W-1:0] hb_weight;
  wire [   `VD_MODE_W-1:0] hb_mode;
  wire [    `VD_FMT_W-1:0] hb_fmt;
  wire [   `VD_FRAC_W-1:0] hb_frac;
  wire [   `VD_QHDR_W-1:0] hb_qhdr;
  wire [  `VD_CAUSE_W-1:0] hb_cause;
  wire                     hb_last;
  wire                     evt_cache_hit;
  wire                     evt_cache_miss;
  wire                     evt_cache_fill;
  wire                     evt_cache_evict;
  wire                     evt_cache_flush;

  vd_cache #(
      .CACHE_KB(CACHE_KB)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .way_rst_n      ({`VD_WAYS{rst_n}}),
      .abort          (abort),
      .idle           (idle),
      .tbl_wr_valid   (tbl_wr_valid),
      .tbl_wr_bank    (tbl_wr_bank),
      .tbl_wr_index   (tbl_wr_index),
      .tbl_wr_data    (tbl_wr_data),
      .tbl_wr_row1    (tbl_wr_row1),
      .cj_valid       (cj_valid),
      .cj_bank        (cj_bank),
      .cj_keep        (cj_keep),
      .rq_valid       (rq_valid),
      .rq_ready       (rq_ready),
      .rq_slot        (rq_slot),
      .rq_gen         (rq_gen),
      .rq_bank        (rq_bank),
      .rq_table       (rq_table),
      .rq_row         (rq_row),
      .rq_addr        (rq_addr),
      .rq_port        (rq_port),
      .rq_beats       (rq_beats),
      .rq_weight      (rq_weight),
      .rq_mode        (rq_mode),
      .rq_fmt         (rq_fmt),
      .rq_frac        (rq_frac),
      .rq_set         (rq_set),
      .mq_valid       (mq_valid),
      .mq_ready       (mq_ready),
      .mq_slot        (mq_slot),
      .mq_gen         (mq_gen),
      .mq_bank        (mq_bank),
      .mq_table       (mq_table),
      .mq_row         (mq_row),
      .mq_addr        (mq_addr),
      .mq_port        (mq_port),
      .mq_beats       (mq_beats),
      .mq_weight      (mq_weight),
      .mq_mode        (mq_mode),
      .mq_fmt         (mq_fmt),
      .mq_frac        (mq_frac),
      .mq_set         (mq_set),
      .mq_fill        (mq_fill),
      .mq_fctx        (mq_fctx),
      .mq_epoch       (mq_epoch),
      .fb_valid       (fb_valid),
      .fb_entry       (fb_entry),
      .fb_beat        (fb_beat),
      .fb_data        (fb_data),
      .fb_err         (fb_err),
      .fb_last        (fb_last),
      .fb_fctx        (fb_fctx),
      .fx_valid       (fx_valid),
      .fx_entry       (fx_entry),
      .hb_valid       (hb_valid),
      .hb_ready       (hb_ready),
      .hb_slot        (hb_slot),
      .hb_gen         (hb_gen),
      .hb_beat        (hb_beat),
      .hb_data        (hb_data),
      .hb_weight      (hb_weight),
      .hb_mode        (hb_mode),
      .hb_fmt         (hb_fmt),
      .hb_frac        (hb_frac),
      .hb_qhdr        (hb_qhdr),
      .hb_cause       (hb_cause),
      .hb_last        (hb_last),
      .evt_cache_hit  (evt_cache_hit),
      .evt_cache_miss (evt_cache_miss),
      .evt_cache_fill (evt_cache_fill),
      .evt_cache_evict(evt_cache_evict),
      .evt_cache_flush(evt_cache_flush)
  );

  // MODEL OBJECTS
  typedef class request_c;

  class table_c;
    bit                   valid;
    bit [           63:0] base;
    bit [ `VD_RCNT_W-1:0] rows;
    bit [           63:0] seed;
    bit [`VD_BEATS_W-1:0] beats;
    bit                   hashed;
    bit [            3:0] mask;
    bit [            1:0] place;
    int                   version;

    function bit enabled();
      return valid && mask != 0;
    endfunction

    function bit same(table_c other);
      return base == other.base && rows == other.rows && seed == other.seed &&
          beats == other.beats && hashed == other.hashed && mask == other.mask &&
          place == other.place;
    endfunction

    function bit reads_port1();
      return enabled() && place != `VD_PLACE_PORT0;
    endfunction

    function table_c copy();
      table_c result = new();
      result.valid   = valid;
      result.base    = base;
      result.rows    = rows;
      result.seed    = seed;
      result.beats   = beats;
      result.hashed  = hashed;
      result.mask    = mask;
      result.place   = place;
      result.version = version;
      return result;
    endfunction
  endclass

  class job_c;
    int                        number;
    bit                        bank;
    int                        count;
    table_c                    tables                 [64];
    bit                        keep;
    bit       [`VD_ROW1_W-1:0] row1;  // port-1 offset
    int                        line;
    bit                        decided;
    bit                        refused;
    int                        era;
    request_c                  first_lookup;
  endclass

  class request_c;
    int                      id;
    job_c                    job;
    int                      table_id;
    bit     [ `VD_ROW_W-1:0] row;
    int                      beats;
    bit     [           3:0] mask;
    int                      set;
    bit     [`VD_ADDR_W-1:0] addr;
    bit                      port;
    bit     [`VD_MODE_W-1:0] mode;
    bit     [ `VD_FMT_W-1:0] fmt;
    bit     [`VD_FRAC_W-1:0] frac;
    int                      version;
    int                      era;
    int                      state;
    int                      next_beat;
    longint                  accept_cycle;
    bit                      expect_hit;
    bit                      expect_miss;
  endclass

  class entry_c;
    int                        index;
    request_c                  req;
    bit       [`VD_FCTX_W-1:0] fctx;
    bit                        fill;
    int                        next_beat;
    bit                        poison;
    longint                    due;
    int                        expire_at;  // beats sent before an expiry, -1 for none
    int                        error_at;  // beat with an error response, -1 for none
    bit                        held;  // waits for a directed release
    int                        hold_at;  // beat the entry stops before, -1 for none
    longint                    first_cycle;
  endclass

  // MODEL STATE
  request_c requests[int];
  request_c send_q[$];
  entry_c entries[ENTRIES];
  int free_entries[$];
  longint filled[string];
  job_c jobs_in_flight[$];
  bit [2:0] bc_kind[$];  // 0 table write, 1 job start
  bit [`VD_TD_W-1:0] bc_data[$];
  bit [`VD_ROW1_W-1:0] bc_row1[$];
  bit [6:0] bc_addr[$];
  bit bc_keep[$];

  // resident set as the model sees it
  bit resident_valid;
  table_c resident[64];
  int resident_line;
  bit [`VD_ROW1_W-1:0] resident_row1;
  int era;  // counts invalidations
  int next_version;
  int next_job;

  bit mshr_epoch;
  int next_id;
  longint cycle;
  int errors;
  int checks;

  // KNOBS
  int rq_pct;
  int mq_ready_pct;
  int hb_ready_pct;
  int fb_pct;
  int lat_min;
  int lat_max;
  int gap_pct;
  int err_pct;
  int expire_pct;
  int merge_pct;
  int burst_pct;  // the last entry goes on with its next beat
  int bc_pct;  // table writes and job starts
  bit hb_hold;
  bit int4_passes;  // the pool takes a beat at most every other cycle
  bit hold_new_entries;
  bit abort_request;
  int next_error_at;  // for the next entry only, -1 for a random choice
  int next_expire_at;

  // COUNTS
  int hits;
  int hits_done;  // hits whose last beat was handed on
  int lookup_misses;
  int port_misses[2];  // misses handed on for each port
  int bypasses;
  int clean_fills;
  int clean_first_beats;
  int flushes_expected;
  int evt_hits;
  int evt_misses;
  int evt_fills;
  int evt_evicts;
  int evt_flushes;
  int fb_beats;
  int expiries;
  int error_beats;
  int aborts;
  int epoch_clears;
  int expected_hits;
  int expected_misses;
  int flushes_uncertain;
  bit verbose;
  int cov_early_used;
  int cov_early_cancelled;
  int cov_late_decisions;
  int header_checks;
  int cov_header_later_beats;
  int cov_header_next_row;  // a row's first hit beat right behind another row's last
  bit last_hit_was_last;
  longint last_hit_cycle;

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // HELPERS
  function automatic void fail(string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endfunction

  function automatic bit [63:0] mix64(bit [63:0] value);
    bit [63:0] z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Row bytes as memory holds them. A new version stands for a host that rewrote the table.
  function automatic bit [511:0] row_data(int version, int table_id, bit [31:0] row, int beat);
    bit [`VD_ROWDATA_W-1:0] data;
    bit [63:0] seed;
    seed = mix64({32'(version), 32'(table_id)} ^ {row, 29'd0, 3'(beat)});
    for (int word = 0; word < 8; word++) begin
      seed = mix64(seed);
      data[word*64+:64] = seed;
    end
    return data;
  endfunction

  // Cache set hash
  function automatic int set_of(int table_id, bit [31:0] row, int line);
    bit     [ 63:0] key;
    bit     [ 63:0] h;
    bit     [127:0] scaled;
    longint         sets;
    if (line == 0) return 0;
    sets   = WAY_BEATS / line;
    key    = {26'd0, 6'(table_id), row};
    h      = key * 64'h9E37_79B9_7F4A_7C15;
    scaled = 128'(h[63:32]) * 128'(sets);
    return int'(scaled >> 32);
  endfunction

  function automatic string fill_key(int era_id, int table_id, bit [31:0] row);
    return $sformatf("%0d/%0d/%0d", era_id, table_id, row);
  endfunction

  function automatic table_c new_table(int beats, bit [3:0] mask);
    table_c t = new();
    t.valid   = 1;
    t.base    = {24'h000040, 6'($urandom_range(63, 0)), 28'($urandom), 6'd0};
    t.rows    = 33'($urandom_range(1 << 20, 1 << 10));
    t.seed    = {$urandom, $urandom};
    t.beats   = 4'(beats);
    t.hashed  = 1'($urandom_range(1, 0));
    t.mask    = mask;
    t.place   = `VD_PLACE_PORT0;
    t.version = next_version++;
    return t;
  endfunction

  function automatic int line_of(job_c job);
    int line = 0;
    for (int t = 0; t < job.count; t++) begin
      if (job.tables[t].enabled() && job.tables[t].beats > line) line = job.tables[t].beats;
    end
    return line;
  endfunction

  function automatic bit reads_port1(job_c job);
    for (int t = 0; t < job.count; t++) begin
      if (job.tables[t].reads_port1()) return 1;
    end
    return 0;
  endfunction

  // KEEP DECISION OF THE MODEL
  function automatic bit keep_allowed(job_c job);
    if (!job.keep || !resident_valid || line_of(job) != resident_line) return 0;
    for (int t = 0; t < job.count; t++) begin
      if (job.tables[t].enabled()) begin
        if (resident[t] == null || !resident[t].enabled() || !job.tables[t].same(resident[t]))
          return 0;
      end
    end
    if (reads_port1(job) && job.row1 != resident_row1) return 0;
    return 1;
  endfunction

  // Called when a job's first lookup is queued. A kept job reads the resident rows, so its
  // tables keep their versions. Any other job may see rewritten memory.
  function automatic void decide(job_c job);
    if (job.decided) return;
    job.decided = 1;
    job.refused = !keep_allowed(job);
    if (!job.refused) begin
      for (int t = 0; t < job.count; t++) begin
        if (job.tables[t].enabled()) job.tables[t].version = resident[t].version;
      end
    end else begin
      era++;
      flushes_expected++;
      if (verbose)
        $display("%0d: job %0d refuses keep, flush %0d", cycle, job.number, flushes_expected);
      for (int t = 0; t < job.count; t++) job.tables[t].version = next_version++;
      resident_valid = 1;
      resident_line  = line_of(job);
      resident_row1  = job.row1;
      for (int t = 0; t < 64; t++) resident[t] = null;
      for (int t = 0; t < job.count; t++) begin
        if (job.tables[t].enabled()) resident[t] = job.tables[t].copy();
      end
    end
    job.era = era;
  endfunction

  function automatic bit [`VD_TD_W-1:0] table_record(table_c t);
    bit [`VD_TD_W-1:0] record = '0;
    record[`VD_TD_BASE]   = t.base;
    record[`VD_TD_ROWS]   = t.rows;
    record[`VD_TD_SEED]   = t.seed;
    record[`VD_TD_MULT]   = $urandom;
    record[`VD_TD_SHIFT]  = 5'($urandom);
    record[`VD_TD_BEATS]  = t.beats;
    record[`VD_TD_HASHED] = t.hashed;
    record[`VD_TD_POLICY] = 2'($urandom_range(2, 0));
    record[`VD_TD_MODE]   = 2'($urandom);
    record[`VD_TD_MASK]   = t.mask;
    record[`VD_TD_VALID]  = t.valid;
    record[`VD_TD_PLACE]  = t.place;
    return record;
  endfunction

  // JOB LOADING
  // Tables are copied, so a later job never changes an earlier job's view.
  function automatic job_c job_like(job_c from);
    job_c job = new_job(from.count);
    for (int t = 0; t < from.count; t++) job.tables[t] = from.tables[t].copy();
    job.row1 = from.row1;
    return job;
  endfunction

  function automatic job_c new_job(int count);
    job_c job = new();
    job.number  = next_job++;
    job.bank    = job.number % 2;
    job.count   = count;
    job.decided = 0;
    return job;
  endfunction

  task automatic load_job(job_c job, bit keep);
    job.keep = keep;

    // a bank is rewritten only when no job of that bank is left
    while (jobs_in_flight.size() > 0 && jobs_in_flight[0].bank == job.bank) begin
      wait_job(jobs_in_flight[0]);
      void'(jobs_in_flight.pop_front());
    end
    for (int t = 0; t < job.count; t++) begin
      bc_kind.push_back(0);
      bc_addr.push_back({job.bank, 6'(t)});
      bc_data.push_back(table_record(job.tables[t]));
      bc_row1.push_back(job.row1);
      bc_keep.push_back(0);
    end
    bc_kind.push_back(1);
    bc_addr.push_back({job.bank, 6'd0});
    bc_data.push_back('0);
    bc_row1.push_back('0);
    bc_keep.push_back(keep);
    jobs_in_flight.push_back(job);
    while (bc_kind.size() > 0) @(posedge clk);
  endtask

  function automatic request_c make_request(job_c job, int table_id, bit [31:0] row);
    request_c request = new();
    table_c   t = job.tables[table_id];
    request.id        = next_id;
    next_id           = (next_id + 1) % (1 << 17);
    request.job       = job;
    request.table_id  = table_id;
    request.row       = row;
    request.beats     = t.beats;
    request.mask      = t.enabled() ? t.mask : 4'd0;
    request.set       = set_of(table_id, row, line_of(job));
    request.addr      = t.base + 64'(row) * 64 * 64'(t.beats);
    request.port      = (t.place == `VD_PLACE_PORT1) || (t.place == `VD_PLACE_STRIPED && row[0]);
    request.mode      = 2'($urandom);
    request.state     = REQ_QUEUED;
    request.next_beat = 0;
    return request;
  endfunction

  task automatic send(job_c job, int table_id, bit [31:0] row, bit expect_hit = 0,
                      bit expect_miss = 0);
    request_c request = make_request(job, table_id, row);
    if (request.mask != 0 && !job.decided) begin
      decide(job);
      job.first_lookup = request;
    end
    request.version      = job.tables[table_id].version;
    request.fmt          = 2'(mix64(64'(request.version)) >> 8);
    request.frac         = 5'((mix64(64'(request.version)) >> 16) % (`VD_MAX_FRAC + 1));
    request.era          = job.decided ? job.era : -1;
    request.expect_hit   = expect_hit;
    request.expect_miss  = expect_miss;
    requests[request.id] = request;
    send_q.push_back(request);
  endtask

  function automatic bit job_resolved(job_c job);
    foreach (requests[id]) begin
      if (requests[id].job == job) begin
        if (requests[id].state == REQ_QUEUED || requests[id].state == REQ_SENT) return 0;
        if (requests[id].state == REQ_HIT && requests[id].next_beat != requests[id].beats) return 0;
      end
    end
    return 1;
  endfunction

  task automatic wait_job(job_c job);
    while (!job_resolved(job)) @(posedge clk);
  endtask

  function automatic bit all_resolved();
    foreach (requests[id]) begin
      if (requests[id].state == REQ_QUEUED || requests[id].state == REQ_SENT) return 0;
      if (requests[id].state == REQ_HIT && requests[id].next_beat != requests[id].beats) return 0;
    end
    return 1;
  endfunction

  function automatic bit entries_quiet();
    for (int i = 0; i < ENTRIES; i++) begin
      if (entries[i] != null && entries[i].fill && !entries[i].held) return 0;
    end
    return 1;
  endfunction

  task automatic wait_quiet();
    int quiet = 0;
    while (quiet < 8) begin
      @(posedge clk);
      if (send_q.size() == 0 && bc_kind.size() == 0 && all_resolved() && entries_quiet() && idle_or_held())
        quiet++;
      else quiet = 0;
    end

    // forget resolved requests
    foreach (requests[id]) begin
      if (requests[id].state != REQ_QUEUED && requests[id].state != REQ_SENT) requests.delete(id);
    end
  endtask

  function automatic bit idle_or_held();
    for (int i = 0; i < ENTRIES; i++) begin
      if (entries[i] != null && entries[i].held) return 1;
    end
    return idle;
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // ABORT AND RESET
  task automatic do_abort();
    abort_request = 1;
    @(posedge clk);
    while (abort_request) @(posedge clk);
    wait_idle();
  endtask

  task automatic wait_idle();
    int waited = 0;
    while (!idle) begin
      @(posedge clk);
      waited++;
      if (waited > IDLE_LIMIT) begin
        fail("no idle after an abort");
        return;
      end
    end
  endtask

  // A job whose first lookup the cache never took made no decision. One taken but not yet
  // answered may or may not have invalidated before the abort.
  function automatic void drop_all();
    foreach (jobs_in_flight[i]) begin
      if (jobs_in_flight[i].decided && jobs_in_flight[i].refused) begin
        if (jobs_in_flight[i].first_lookup.state == REQ_QUEUED) flushes_expected--;
        else if (jobs_in_flight[i].first_lookup.state == REQ_SENT) flushes_uncertain++;
      end
    end
    foreach (requests[id]) begin
      if (requests[id].state != REQ_MISS &&
          !(requests[id].state == REQ_HIT && requests[id].next_beat == requests[id].beats))
        requests[id].state = REQ_DROPPED;
    end
    send_q.delete();
    for (int i = 0; i < ENTRIES; i++) begin
      if (entries[i] != null) begin
        entries[i] = null;
        free_entries.push_back(i);
      end
    end
    jobs_in_flight.delete();
    resident_valid = 0;
    era++;
  endfunction

  task automatic do_reset();
    @(negedge clk);
    rst_n = 0;
    drop_all();
    bc_kind.delete();
    bc_addr.delete();
    bc_data.delete();
    bc_row1.delete();
    bc_keep.delete();
    mshr_epoch = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    @(posedge clk);
    check_reset_quiet();
  endtask

  // Nothing happens without a cause, so the cache is idle and no event pulses after reset.
  task automatic check_reset_quiet();
    int events_before;
    events_before = evt_hits + evt_misses + evt_fills + evt_evicts + evt_flushes;
    repeat (8) begin
      @(posedge clk);
      checks++;
      if (!idle) fail("not idle after reset");
    end
    if (evt_hits + evt_misses + evt_fills + evt_evicts + evt_flushes != events_before)
      fail("an event pulsed after reset without a request");
  endtask

  // DRIVER AND MONITOR
  // One process samples every handshake at the edge and drives the next cycle's inputs.
  entry_c fb_pick;
  bit was_running = 0;  // out of reset in the cycle before

  always @(posedge clk) begin
    request_c request;
    entry_c   entry;
    int       candidates[$];
    cycle++;

    // EVENTS
    // An event of the cycle before a reset is still counted, as the handshake behind it was.
    if (rst_n || was_running) begin
      evt_hits += evt_cache_hit;
      evt_misses += evt_cache_miss;
      evt_fills += evt_cache_fill;
      evt_evicts += evt_cache_evict;
      evt_flushes += evt_cache_flush;
      if (verbose && evt_cache_flush) $display("%0d: flush event %0d", cycle, evt_flushes);
    end
    was_running = rst_n;

    if (!rst_n) begin
      rq_valid     <= 0;
      tbl_wr_valid <= 0;
      cj_valid     <= 0;
      fb_valid     <= 0;
      fx_valid     <= 0;
      abort        <= 0;
      mq_ready     <= 0;
      hb_ready     <= 0;
    end else begin
      // KEEP DECISION COVERAGE
      if (u_dut.u_keep.state_reg == 2'd0 && u_dut.u_keep.decide_req) begin
        if (u_dut.u_keep.early_valid_reg[u_dut.u_keep.look_bank]) cov_early_used++;
        else cov_late_decisions++;
      end
      if (u_dut.u_keep.walk_cancel) cov_early_cancelled++;

      // REQUESTS TAKEN
      if (rq_valid && rq_ready && !abort) begin
        request = send_q.pop_front();
        request.state = REQ_SENT;
        request.accept_cycle = cycle;
      end

      // MISSES
      if (mq_valid && mq_ready && !abort) check_miss();

      // HITS
      if (hb_valid && hb_ready && !abort) check_hit_beat();

      // ABORT
      if (abort) begin
        abort <= 0;
      end else if (abort_request) begin
        abort <= 1;
        abort_request = 0;
        aborts++;
        if (verbose) $display("%0d: abort, flush %0d", cycle, flushes_expected + 1);
        drop_all();
        flushes_expected++;
      end

      // NEXT REQUEST
      if (!(rq_valid && !rq_ready) || abort) begin
        if (send_q.size() > 0 && !abort_request && $urandom_range(99, 0) < rq_pct) begin
          request = send_q[0];
          rq_valid  <= 1;
          rq_slot   <= request.id[16:11];
          rq_gen    <= request.id[10:8];
          rq_weight <= request.id[7:0];
          rq_bank   <= request.job.bank;
          rq_table  <= 6'(request.table_id);
          rq_row    <= request.row;
          rq_addr   <= request.addr;
          rq_port   <= request.port;
          rq_beats  <= 4'(request.beats);
          rq_mode   <= request.mode;
          rq_fmt    <= request.fmt;
          rq_frac   <= request.frac;
          rq_set    <= 10'(request.set);
        end else begin
          rq_valid <= 0;
        end
      end

      // BROADCAST
      tbl_wr_valid <= 0;
      cj_valid     <= 0;
      if (bc_kind.size() > 0 && $urandom_range(99, 0) < bc_pct) begin
        if (bc_kind[0] == 0) begin
          tbl_wr_valid <= 1;
          tbl_wr_bank  <= bc_addr[0][6];
          tbl_wr_index <= bc_addr[0][5:0];
          tbl_wr_data  <= bc_data[0];
          tbl_wr_row1  <= bc_row1[0];
        end else begin
          cj_valid <= 1;
          cj_bank  <= bc_addr[0][6];
          cj_keep  <= bc_keep[0];
        end
        void'(bc_kind.pop_front());
        void'(bc_addr.pop_front());
        void'(bc_data.pop_front());
        void'(bc_row1.pop_front());
        void'(bc_keep.pop_front());
      end

      // READY
      mq_ready <= $urandom_range(99, 0) < mq_ready_pct;
      hb_ready <= !hb_hold && $urandom_range(99, 0) < hb_ready_pct && !(int4_passes && hb_ready);

      // FILL BEATS AND EXPIRIES
      fb_valid <= 0;
      fx_valid <= 0;
      candidates.delete();
      for (int i = 0; i < ENTRIES; i++) begin
        entry = entries[i];
        if (entry != null && entry.fill && !entry.held && entry.due <= cycle &&
            entry.next_beat != entry.hold_at)
          candidates.push_back(i);
      end
      if (candidates.size() > 0 && $urandom_range(99, 0) < fb_pct && !abort_request) begin
        entry = entries[candidates[$urandom_range(candidates.size()-1, 0)]];
        if (fb_pick != null && entries[fb_pick.index] == fb_pick && fb_pick.fill && !fb_pick.held &&
            fb_pick.due <= cycle && fb_pick.next_beat != fb_pick.hold_at && $urandom_range(
                99, 0
            ) < burst_pct)
          entry = fb_pick;
        fb_pick = entry;
        if (entry.expire_at == entry.next_beat) begin
          fx_valid <= 1;
          fx_entry <= 8'(entry.index);
          expiries++;
          finish_entry(entry);
        end else begin
          send_beat(entry);
        end
      end
    end
  end

  task automatic send_beat(entry_c entry);
    bit err;
    bit last;
    err  = (entry.error_at == entry.next_beat);
    last = (entry.next_beat == entry.req.beats - 1);
    fb_valid <= 1;
    fb_entry <= 8'(entry.index);
    fb_beat <= 3'(entry.next_beat);
    fb_err <= err;
    fb_last <= last;
    fb_fctx <= entry.fctx;
    fb_data <= err ? {16{$urandom}} : row_data(
        entry.req.version, entry.req.table_id, entry.req.row, entry.next_beat
    );
    fb_beats++;
    if (entry.next_beat == 0) entry.first_cycle = cycle;
    if (entry.next_beat == 0 && !err) clean_first_beats++;
    if (err) begin
      entry.poison = 1;
      error_beats++;
    end
    entry.next_beat++;
    entry.due = cycle + (($urandom_range(99, 0) < gap_pct) ? $urandom_range(6, 1) : 0);
    if (last) begin
      if (!entry.poison && entry.req.era >= 0) begin
        filled[fill_key(entry.req.era, entry.req.table_id, entry.req.row)] = cycle;
        clean_fills++;
      end
      finish_entry(entry);
    end
  endtask

  function automatic void finish_entry(entry_c entry);
    entries[entry.index] = null;
    free_entries.push_back(entry.index);
  endfunction

  task automatic check_miss();
    int       id;
    request_c request;
    entry_c   entry;
    int       slot;
    checks++;
    id = {mq_slot, mq_gen, mq_weight};
    if (!requests.exists(id)) begin
      fail($sformatf("miss for unknown request %0d", id));
      return;
    end
    request = requests[id];
    if (request.state != REQ_SENT) begin
      fail($sformatf("request %0d got a second outcome (state %0d)", id, request.state));
      return;
    end
    request.state = REQ_MISS;
    if (mq_bank != request.job.bank || mq_table != 6'(request.table_id) || mq_row != request.row ||
        mq_addr != request.addr || mq_port !== request.port || mq_beats != 4'(request.beats) ||
        mq_mode != request.mode ||
        mq_set != 10'(request.set) || mq_fmt !== request.fmt || mq_frac !== request.frac)
      fail($sformatf("miss of request %0d changed its fields", id));
    if (mq_fill != (request.mask != 0))
      fail($sformatf("request %0d: fill flag %0d with mask %h", id, mq_fill, request.mask));
    if (request.expect_hit)
      fail($sformatf("request %0d (row %0d) missed, a hit was due", id, request.row));
    if (request.mask != 0) lookup_misses++;
    else bypasses++;
    port_misses[mq_port]++;

    // MISS TRACKER STAND-IN
    if (mq_epoch != mshr_epoch) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (entries[i] != null) entries[i].fill = 0;
      end
      mshr_epoch = mq_epoch;
      epoch_clears++;
    end
    if (!mq_fill) return;

    // a request merged into an open entry of the same row leaves that entry as it is
    for (int i = 0; i < ENTRIES; i++) begin
      entry = entries[i];
      if (entry != null && entry.next_beat == 0 && entry.req.job == request.job &&
          entry.req.table_id == request.table_id && entry.req.row == request.row &&
          $urandom_range(
              99, 0
          ) < merge_pct)
        return;
    end
    if (free_entries.size() == 0) return;
    slot = free_entries.pop_front();
    entry = new();
    entry.index = slot;
    entry.req = request;
    entry.fctx = mq_fctx;
    entry.fill = 1;
    entry.next_beat = 0;
    entry.poison = 0;
    entry.held = hold_new_entries;
    entry.hold_at = -1;
    entry.due = cycle + $urandom_range(lat_max, lat_min);
    entry.expire_at = ($urandom_range(999, 0) < expire_pct) ? $urandom_range(request.beats - 1, 0) :
        -1;
    entry.error_at = ($urandom_range(999, 0) < err_pct) ? $urandom_range(request.beats - 1, 0) : -1;
    if (next_error_at >= 0) entry.error_at = next_error_at;
    if (next_expire_at >= 0) entry.expire_at = next_expire_at;
    next_error_at  = -1;
    next_expire_at = -1;
    entries[slot]  = entry;
  endtask

  task automatic check_hit_beat();
    int               id;
    request_c         request;
    bit       [511:0] expected;
    string            key;
    checks++;
    id = {hb_slot, hb_gen, hb_weight};
    if (!requests.exists(id)) begin
      fail($sformatf("hit beat for unknown request %0d", id));
      return;
    end
    request = requests[id];
    if (hb_beat == 0) begin
      if (request.state != REQ_SENT) begin
        fail($sformatf("request %0d got a second outcome (state %0d)", id, request.state));
        return;
      end
      request.state = REQ_HIT;
      hits++;
      if (request.mask == 0) fail($sformatf("request %0d hit with mask 0", id));
      if (request.expect_miss)
        fail($sformatf("request %0d (row %0d) hit, a miss was due", id, request.row));
      key = fill_key(request.era, request.table_id, request.row);
      if (!filled.exists(key) || filled[key] >= cycle)
        fail($sformatf(
             "request %0d hit row %0d of table %0d, which no clean fill of its era wrote",
             id,
             request.row,
             request.table_id
             ));
    end else if (request.state != REQ_HIT) begin
      fail($sformatf("request %0d: beat %0d without beat 0", id, hb_beat));
      return;
    end
    if (hb_beat != 3'(request.next_beat))
      fail($sformatf("request %0d: beat %0d, expected %0d", id, hb_beat, request.next_beat));
    if (hb_last) hits_done++;
    if (hb_last != (request.next_beat == request.beats - 1))
      fail($sformatf(
           "request %0d: last flag %0d on beat %0d of %0d", id, hb_last, hb_beat, request.beats));
    if (hb_cause != 0 || hb_mode != request.mode) fail($sformatf("request %0d: cause or mode", id));
    if (hb_fmt !== request.fmt || hb_frac !== request.frac)
      fail($sformatf(
           "request %0d: format %0d F %0d, expected %0d and %0d",
           id,
           hb_fmt,
           hb_frac,
           request.fmt,
           request.frac
           ));

    // The header is the low word of the row's first beat.
    expected = row_data(request.version, request.table_id, request.row, 0);
    header_checks++;
    if (hb_qhdr !== expected[`VD_QHDR_W-1:0])
      fail($sformatf(
           "request %0d: header %h on beat %0d, expected %h",
           id,
           hb_qhdr,
           hb_beat,
           expected[`VD_QHDR_W-1:0]
           ));
    if (hb_beat != 0) cov_header_later_beats++;
    if (hb_beat == 0 && last_hit_was_last && last_hit_cycle == cycle - 1) cov_header_next_row++;
    last_hit_was_last = hb_last;
    last_hit_cycle    = cycle;
    expected = row_data(request.version, request.table_id, request.row, request.next_beat);
    if (hb_data != expected)
      fail($sformatf(
           "request %0d: data of beat %0d of row %0d table %0d differs",
           id,
           hb_beat,
           request.row,
           request.table_id
           ));
    request.next_beat++;
  endtask

  // KNOB SETS
  task automatic set_defaults();
    rq_pct           = 80;
    mq_ready_pct     = 80;
    hb_ready_pct     = 80;
    fb_pct           = 70;
    lat_min          = 4;
    lat_max          = 40;
    gap_pct          = 20;
    err_pct          = 0;
    expire_pct       = 0;
    merge_pct        = 50;
    burst_pct        = 0;
    bc_pct           = 80;
    hb_hold          = 0;
    int4_passes      = 0;
    hold_new_entries = 0;
    next_error_at    = -1;
    next_expire_at   = -1;
  endtask

  task automatic release_held();
    for (int i = 0; i < ENTRIES; i++) begin
      if (entries[i] != null && entries[i].held) begin
        entries[i].held = 0;
        entries[i].due  = cycle;
      end
    end
  endtask

  // Rows of one table whose set is the given one.
  function automatic void rows_in_set(int table_id, int line, int set, int count,
                                      ref bit [31:0] found[$]);
    bit [`VD_ROW_W-1:0] row = 0;
    found.delete();
    while (found.size() < count) begin
      if (set_of(table_id, row, line) == set) found.push_back(row);
      row++;
    end
  endfunction

  // Rows of one table that fall in distinct sets.
  function automatic void rows_apart(int table_id, int line, int count, ref bit [31:0] found[$]);
    bit                 used    [int];
    bit [`VD_ROW_W-1:0] row = 7;
    found.delete();
    while (found.size() < count) begin
      if (!used.exists(set_of(table_id, row, line))) begin
        used[set_of(table_id, row, line)] = 1;
        found.push_back(row);
      end
      row += 3;
    end
  endfunction

  function automatic int valid_lines();
    int total = 0;
    for (int way = 0; way < 4; way++) total += $countones(u_dut.line_valid_reg[way]);
    return total;
  endfunction

  `include "tb_cache_tests.svh"

  // MAIN
  initial begin
    string test;
    int    scale;
    int    assertion_failures;
    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("scale=%d", scale)) scale = 1;
    verbose = $test$plusargs("verbose");
    errors = 0;
    checks = 0;
    cycle = 0;
    next_id = 0;
    next_version = 1;
    next_job = 0;
    era = 0;
    mshr_epoch = 0;
    resident_valid = 0;
    abort_request = 0;
    for (int i = 0; i < ENTRIES; i++) begin
      entries[i] = null;
      free_entries.push_back(i);
    end
    set_defaults();
    rq_valid = 0;
    tbl_wr_valid = 0;
    cj_valid = 0;
    fb_valid = 0;
    fx_valid = 0;
    abort = 0;
    mq_ready = 0;
    hb_ready = 0;

    rst_n = 0;
    repeat (4) @(negedge clk);
    rst_n = 1;
    @(posedge clk);
    check_reset_quiet();

    if (test == "all" || test == "directed") run_directed();
    if (test == "all" || test == "lines") run_lines();
    if (test == "all" || test == "random") run_random(scale);

    // END OF TEST
    wait_quiet();
    checks++;

    // a hit counts when its last beat is handed on and a miss when the miss tracker takes it
    if (evt_hits != hits_done)
      fail($sformatf("hit events %0d, hits handed on %0d", evt_hits, hits_done));
    if (evt_misses != lookup_misses)
      fail($sformatf("miss events %0d, lookup misses handed on %0d", evt_misses, lookup_misses));
    if (evt_flushes > flushes_expected || evt_flushes < flushes_expected - flushes_uncertain)
      fail($sformatf(
           "flush events %0d, expected %0d (%0d uncertain)",
           evt_flushes,
           flushes_expected,
           flushes_uncertain
           ));
    // every eviction needs a clean first beat
    if (evt_evicts > clean_first_beats)
      fail($sformatf(
           "evict events %0d exceed the %0d clean first beats sent", evt_evicts, clean_first_beats
           ));
    if (evt_fills > clean_fills)
      fail($sformatf("fill events %0d exceed the %0d clean fills sent", evt_fills, clean_fills));
    $display("checks %0d, hits %0d, lookup misses %0d, bypasses %0d, clean fills %0d", checks,
             hits, lookup_misses, bypasses, clean_fills);
    $display("events: hit %0d, miss %0d, fill %0d, evict %0d, flush %0d", evt_hits, evt_misses,
             evt_fills, evt_evicts, evt_flushes);
    $display("fill beats %0d, error beats %0d, expiries %0d, aborts %0d, epoch clears %0d",
             fb_beats, error_beats, expiries, aborts, epoch_clears);
    $display("directed hits due %0d, misses due %0d", expected_hits, expected_misses);
    $display(
        "keep decisions: %0d from an early compare, %0d at the lookup, %0d early compares cancelled",
        cov_early_used, cov_late_decisions, cov_early_cancelled);
    $display("headers: checks %0d, later beats %0d, rows back to back %0d", header_checks,
             cov_header_later_beats, cov_header_next_row);
    $display("misses for port 0 %0d, for port 1 %0d", port_misses[0], port_misses[1]);
    if (hits == 0 || evt_fills == 0) fail("no hit or no fill seen");
    if (test != "lines" && (port_misses[0] == 0 || port_misses[1] == 0))
      fail("misses did not reach both ports");
    if (cov_header_later_beats == 0) fail("no header checked past a row's first beat");
    if ((test == "all" || test == "directed") && cov_header_next_row == 0)
      fail("no hit row right behind another");
    assertion_failures = u_dut.u_cache_sva.failures + u_dut.u_fill.u_fill_sva.failures +
        u_dut.u_hitq.u_hitq_sva.failures;
    if (assertion_failures != 0) fail($sformatf("%0d assertion failures", assertion_failures));
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
