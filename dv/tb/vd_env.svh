// ENVIRONMENT
class vd_env;
  virtual vd_clk_if vif;
  vd_row_mem row;  // row port 0
  vd_row_mem row1;  // row port 1
  vd_row_window both;  // busy window over both row ports
  bit row1_follows = 1;  // port 1 takes port 0's latency, stall and error knobs
  vd_axi_mem mem;
  vd_lite lite;
  vd_scoreboard sb;
  vd_cover cov;
  vd_alloc alloc;
  vd_knobs knobs;
  string test_name;
  int num_slots;
  int num_reads;
  int cache_kb;
  int tile_dim;
  int row_ports;

  // clock, reset and watchdog
  longint cycle;
  longint max_cycles = 400_000;
  bit rst_n;
  int reset_left;
  bit [RESET_DEPTH+1:0] reset_seen;  // rst_n low at the last edges, the latest in bit 0
  longint since_release;
  longint release_cycle;  // last edge that sampled rst_n low
  longint master_offers;  // cycles with a VALID out of either master port since the release
  bit row_in_reset;  // reset and watchdog pause of the cycle, for the port-1 model
  bit row_pause;

  // host state
  longint unsigned ring_base;
  int ring_log2;
  bit [15:0] producer;
  bit [31:0] int_enable;
  bit [15:0] coal_count = 1;
  bit [31:0] coal_timer;
  bit [31:0] wdog_cycles = 100_000;  // value in the engine
  bit [31:0] wdog_target = 100_000;  // value the test wants
  bit enable_expected;
  bit abort_done_expected;
  bit check_merges = 1;
  bit irq_level;
  longint irq_rise_cycle = -1;
  bit trace_irq;
  bit irq_trace[longint];  // irq level by cycle while traced
  longint cycle_counter_clear;

  // counters preloaded through the register file's backdoor
  int counter_slots;  // counters the backdoor reaches, set by the testbench
  bit [31:0] counter_deposit[int];  // slot to value, deposited at the next falling edge
  bit [31:0] counter_preload[bit [11:0]];  // register to the value preloaded behind it
  bit [31:0] sat_deposit[bit [11:0]];  // ERR_SAT and ERR_INTER_SAT, held apart from the array
  bit [31:0] counter_raw[bit [11:0]];  // register to the value it last read

  function new(virtual vd_clk_if vif, int num_slots, int num_reads, int cache_kb, int tile_dim,
               int row_ports = 2);
    this.vif = vif;
    this.num_slots = num_slots;
    this.num_reads = num_reads;
    this.cache_kb = cache_kb;
    this.tile_dim = tile_dim;
    this.row_ports = row_ports;
    vd_table::row_ports = row_ports;
    row = new();
    row.num_reads = num_reads;
    mem = new();
    lite = new();
    sb = new(row, mem);
    sb.cache.cache_kb = cache_kb;
    mem.sb = sb;
    alloc = new();
    knobs = new();
    cov = new(num_slots, num_reads, cache_kb, tile_dim);
    cov.sb = sb;
    sb.cov = cov;
    row.cov = cov;
    rst_n = 0;
    reset_left = 10;
  endfunction

  // Port 1's model is made by the process that runs it, since a new object takes a seed from
  // the process that makes it and the test's own draws must stay as they were
  function void attach_port1(vd_row_mem port1, vd_row_window window);
    row1 = port1;
    row1.num_reads = num_reads;
    row1.cov = cov;
    row1.other = row;
    row.other = row1;
    both = window;
    row.both = both;
    row1.both = both;
    sb.rows[1] = row1;
  endfunction

  function int reads_outstanding();
    return row.outstanding + row1.outstanding;
  endfunction

  function longint last_row_beat();
    return row.last_beat_cycle > row1.last_beat_cycle ? row.last_beat_cycle : row1.last_beat_cycle;
  endfunction

  // Busy window of both ports over the rows of a run of jobs, with each job's port-1 offset
  function void measure_rows(vd_job jobs[$]);
    longint unsigned lo[2];
    longint unsigned hi[2];
    lo = '{64'hFFFF_FFFF_FFFF_FFFF, 64'hFFFF_FFFF_FFFF_FFFF};
    hi = '{0, 0};
    foreach (jobs[j]) begin
      foreach (jobs[j].tbl[t]) begin
        vd_table table_desc = jobs[j].tbl[t];
        for (int port = 0; port < 2; port++) begin
          longint unsigned first;
          longint unsigned span;
          if (table_desc.port_rows(port) == 0) continue;
          first = table_desc.base + (port ? longint'(jobs[j].row1_offset) << 12 : 64'd0);
          span  = table_desc.port_rows(port) * 64 * table_desc.beats;
          if (first < lo[port]) lo[port] = first;
          if (first + span > hi[port]) hi[port] = first + span;
        end
      end
    end
    both.clear();
    both.measure_lo = lo;
    both.measure_hi = hi;
  endfunction
  // PLUSARGS
  static function int arg(string name, int value);
    int parsed;
    if ($value$plusargs({name, "=%d"}, parsed)) return parsed;
    return value;
  endfunction

  function void apply_plusargs();
    knobs.samples_min = arg("SAMPLES_MIN", knobs.samples_min);
    knobs.samples_max = arg("SAMPLES_MAX", knobs.samples_max);
    knobs.features_max = arg("FEATURES_MAX", knobs.features_max);
    knobs.tables_max = arg("TABLES_MAX", knobs.tables_max);
    knobs.len_min = arg("LEN_MIN", knobs.len_min);
    knobs.len_max = arg("LEN_MAX", knobs.len_max);
    knobs.modes_mask = arg("MODES", knobs.modes_mask);
    knobs.policy_mask = arg("POLICIES", knobs.policy_mask);
    knobs.hashed_pct = arg("HASHED", knobs.hashed_pct);
    knobs.beats_min = arg("BEATS_MIN", knobs.beats_min);
    knobs.beats_max = arg("BEATS_MAX", knobs.beats_max);
    knobs.malformed_pm = arg("MALFORMED", knobs.malformed_pm);
    knobs.bad_table_pct = arg("BAD_TABLE", knobs.bad_table_pct);
    knobs.hot_pct = arg("HOT", knobs.hot_pct);
    knobs.oor_pct = arg("OOR", knobs.oor_pct);
    knobs.repeat_pct = arg("REPEAT", knobs.repeat_pct);
    knobs.features_min = arg("FEATURES_MIN", knobs.features_min);
    knobs.tables_min = arg("TABLES_MIN", knobs.tables_min);
    knobs.empty_pct = arg("EMPTY", knobs.empty_pct);
    knobs.long_pct = arg("LONG", knobs.long_pct);
    knobs.hot_count = arg("HOT_COUNT", knobs.hot_count);
    knobs.cache_mask_pct = arg("CACHE_MASK", knobs.cache_mask_pct);
    knobs.reuse_tables_pct = arg("REUSE_TABLES", knobs.reuse_tables_pct);
    knobs.reuse_move_pct = arg("REUSE_MOVE", knobs.reuse_move_pct);
    knobs.rows_mask = arg("ROWS_MASK", knobs.rows_mask);
    knobs.fixed_rows = arg("FIXED_ROWS", int'(knobs.fixed_rows));
    knobs.mask_mode = arg("MASK_MODE", knobs.mask_mode);
    if ($test$plusargs("MASK=")) begin
      knobs.mask_mode  = MASKS_FIXED;
      knobs.mask_value = 4'(arg("MASK", 15));
    end
    knobs.keep_pct = arg("KEEP_PCT", knobs.keep_pct);
    knobs.zipf_milli = arg("ZIPF", knobs.zipf_milli);
    knobs.fmt_mask = arg("FMT_MASK", knobs.fmt_mask);
    knobs.frac_min = arg("FRAC_MIN", knobs.frac_min);
    knobs.frac_max = arg("FRAC_MAX", knobs.frac_max);
    knobs.int4_wide_pct = arg("INT4_WIDE", knobs.int4_wide_pct);
    knobs.format_bad_pct = arg("FORMAT_BAD", knobs.format_bad_pct);
    knobs.elems_pct = arg("ELEMS", knobs.elems_pct);
    knobs.elems_over_pct = arg("ELEMS_OVER", knobs.elems_over_pct);
    knobs.nonfinite_pm = arg("NONFINITE", knobs.nonfinite_pm);
    knobs.header_mask = arg("HEADER_MASK", knobs.header_mask);
    knobs.packed_pct = arg("PACKED", knobs.packed_pct);
    knobs.varint_lengths = arg("VARINT_LENGTHS", knobs.varint_lengths);
    knobs.overlong_pct = arg("OVERLONG", knobs.overlong_pct);
    knobs.wide_delta_pct = arg("WIDE_DELTA", knobs.wide_delta_pct);
    knobs.range_back_pct = arg("RANGE_BACK", knobs.range_back_pct);
    knobs.range_gap_pct = arg("RANGE_GAP", knobs.range_gap_pct);
    row.interleave_pct = arg("ROW_INTERLEAVE", row.interleave_pct);
    mem.r_interleave_pct = arg("R_INTERLEAVE", mem.r_interleave_pct);
    row.lat_min = arg("LAT_MIN", row.lat_min);
    row.lat_max = arg("LAT_MAX", row.lat_max);
    row.ar_stall_pct = arg("ROW_AR_STALL", row.ar_stall_pct);
    row.ar_stall_run = arg("ROW_AR_STALL_RUN", row.ar_stall_run);
    row.r_stall_pct = arg("ROW_R_STALL", row.r_stall_pct);
    row.r_stall_run = arg("ROW_R_STALL_RUN", row.r_stall_run);
    row.err_ppm = arg("ROW_ERR_PPM", row.err_ppm);

    // Port 1 follows port 0 unless a case set it apart, and ROW1_ plusargs override it
    if (row1_follows) row1.follow(row);
    row1.interleave_pct = arg("ROW1_INTERLEAVE", row1.interleave_pct);
    row1.lat_min = arg("ROW1_LAT_MIN", row1.lat_min);
    row1.lat_max = arg("ROW1_LAT_MAX", row1.lat_max);
    row1.ar_stall_pct = arg("ROW1_AR_STALL", row1.ar_stall_pct);
    row1.ar_stall_run = arg("ROW1_AR_STALL_RUN", row1.ar_stall_run);
    row1.r_stall_pct = arg("ROW1_R_STALL", row1.r_stall_pct);
    row1.r_stall_run = arg("ROW1_R_STALL_RUN", row1.r_stall_run);
    row1.err_ppm = arg("ROW1_ERR_PPM", row1.err_ppm);
    if ($test$plusargs("ROW0_HALF")) row.half_rate = 1;
    if ($test$plusargs("ROW1_HALF")) row1.half_rate = 1;
    knobs.place_mask = arg("PLACES", knobs.place_mask);
    knobs.row1_kinds = arg("ROW1_KINDS", knobs.row1_kinds);
    if ($test$plusargs("ROW1_OFFSET=")) begin
      knobs.row1_kinds = 1 << ROW1_FIXED;
      knobs.row1_fixed = arg("ROW1_OFFSET", 0);
    end
    mem.aw_stall_pct = arg("AW_STALL", mem.aw_stall_pct);
    mem.aw_stall_run = arg("AW_STALL_RUN", mem.aw_stall_run);
    mem.w_stall_pct = arg("W_STALL", mem.w_stall_pct);
    mem.w_stall_run = arg("W_STALL_RUN", mem.w_stall_run);
    mem.ar_stall_pct = arg("AR_STALL", mem.ar_stall_pct);
    mem.ar_stall_run = arg("AR_STALL_RUN", mem.ar_stall_run);
    mem.r_gap_pct = arg("R_GAP", mem.r_gap_pct);
    mem.r_gap_run = arg("R_GAP_RUN", mem.r_gap_run);
    mem.r_lat_min = arg("R_LAT_MIN", mem.r_lat_min);
    mem.r_lat_max = arg("R_LAT_MAX", mem.r_lat_max);
    mem.b_gap_pct = arg("B_GAP", mem.b_gap_pct);
    mem.b_gap_run = arg("B_GAP_RUN", mem.b_gap_run);
    mem.b_lat_min = arg("B_LAT_MIN", mem.b_lat_min);
    mem.b_lat_max = arg("B_LAT_MAX", mem.b_lat_max);
    mem.r_err_ppm = arg("STREAM_ERR_PPM", mem.r_err_ppm);
    mem.b_hold_cycles = arg("B_HOLD", mem.b_hold_cycles);
    mem.b_hold_period = arg("B_HOLD_PERIOD", mem.b_hold_period);
    mem.b_hold_mask = arg("B_HOLD_MASK", mem.b_hold_mask);
    max_cycles = arg("MAX_CYCLES", int'(max_cycles));

    // A short watchdog makes the number of row reads depend on expiries
    if ($test$plusargs("WDOG_CYCLES=")) begin
      wdog_target  = arg("WDOG_CYCLES", 0);
      check_merges = 0;
    end
    vd_log::verbose  = arg("VERBOSE", 0);
    vd_ref::row_salt = ROW_SALT ^ longint'(arg("ROW_SALT", 0));
  endfunction

  // CYCLE
  function void tick(input row_req_t row_in, input row_req_t row1_in, input axi_req_t axi_in,
                     input lite_rsp_t lite_in, input logic irq_in, output row_rsp_t row_out,
                     output axi_rsp_t axi_out, output lite_req_t lite_out, output bit rst_n_out);
    bit in_reset;
    bit reset_next;
    cycle++;
    if (cycle > max_cycles) begin
      $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, max_cycles);
    end
    in_reset = !rst_n;
    if (reset_left > 0) reset_left--;
    reset_next = reset_left > 0;
    if (in_reset) since_release = 0;
    else since_release++;
    if (reset_seen[RESET_DEPTH:0] != 0) check_quiet(row_in, row1_in, axi_in, lite_in, irq_in);
    if (reset_seen == 1 << (RESET_DEPTH + 1)) check_slave_ready(lite_in);
    reset_seen = {reset_seen[RESET_DEPTH:0], in_reset};
    if (in_reset) master_offers = 0;
    else if (row_in.arvalid || row1_in.arvalid || axi_in.arvalid || axi_in.awvalid || axi_in.wvalid)
      master_offers++;
    row_in_reset = in_reset;
    row_pause = (row.waiting(row_in) || row1.waiting(row1_in)) &&
        !(row.taken(row_in) || row1.taken(row1_in));
    row_out = row.tick(row_in, in_reset, cycle, row_pause);
    axi_out  = mem.tick(axi_in, in_reset, since_release >= RESET_DEPTH + 2, cycle);
    lite_out = lite.tick(lite_in, in_reset, reset_next, cycle);
    if (!in_reset) begin
      if ($isunknown(irq_in)) vd_log::error($sformatf("irq unknown at cycle %0d", cycle));
      if (irq_in && !irq_level) begin
        irq_rise_cycle = cycle;
        cov.on_irq_rise(coal_count, coal_timer, int_enable);
      end
      if (trace_irq) irq_trace[cycle] = irq_in;
      irq_level = irq_in;
    end else irq_level = 0;
    if (in_reset && !reset_next) release_cycle = cycle;
    rst_n = !reset_next;
    rst_n_out = rst_n;
  endfunction

  // Port 1's answer, after port 0's model has run in the same cycle. A one-port design must
  // hold port 1's outputs low and ignore its inputs, which get changing values with RVALID low.
  function row_rsp_t tick_port1(row_req_t row1_in);
    row_rsp_t junk;
    if (row_ports == 1) begin
      if (!row_in_reset) begin
        vd_log::check({row1_in.arvalid, row1_in.rready, row1_in.arid, row1_in.araddr, row1_in.arlen} === '0,
                      $sformatf("one-port design: row port 1 outputs not low at cycle %0d", cycle));
      end
      junk = '0;
      junk.arready = $urandom_range(1);
      junk.rid = 8'($urandom);
      junk.rdata = {16{$urandom}};
      junk.rresp = 2'($urandom);
      junk.rlast = $urandom_range(1);
      return junk;
    end
    if (row_in_reset) both.clear();
    junk = row1.tick(row1_in, row_in_reset, cycle, row_pause);
    if (row1.outstanding != 0) begin
      vd_log::check(row.outstanding + row1.outstanding <= num_reads, $sformatf(
                    "%0d row reads outstanding on port 0 and %0d on port 1, above NUM_READS",
                    row.outstanding,
                    row1.outstanding
                    ));
    end
    return junk;
  endfunction

  function void check_quiet(row_req_t row_in, row_req_t row1_in, axi_req_t axi_in,
                            lite_rsp_t lite_in, logic irq_in);
    logic [15:0] outputs;
    outputs = {
      row_in.arvalid,
      row_in.rready,
      row1_in.arvalid,
      row1_in.rready,
      axi_in.awvalid,
      axi_in.wvalid,
      axi_in.bready,
      axi_in.arvalid,
      axi_in.rready,
      lite_in.awready,
      lite_in.wready,
      lite_in.bvalid,
      lite_in.arready,
      lite_in.rvalid,
      irq_in,
      1'b0
    };
    vd_log::check(outputs === 16'd0, $sformatf(
                  "ready, valid or irq not low in reset (0x%04h) at cycle %0d", outputs, cycle));
  endfunction

  // The register slave is idle after reset, so its readies rise together at the first edge the
  // port flops leave reset.
  function void check_slave_ready(lite_rsp_t lite_in);
    vd_log::check({lite_in.awready, lite_in.wready, lite_in.arready} === 3'b111, $sformatf(
                  "register slave not ready %0d edges after the reset, at cycle %0d",
                  RESET_DEPTH + 2,
                  cycle
                  ));
  endfunction

  // Edge at which an access offered in the first cycle after reset is accepted
  function longint first_accept_cycle();
    return release_cycle + RESET_DEPTH + 2;
  endfunction

  function void check_first_accept(vd_lite_txn txn, string name);
    vd_log::check(txn.accept_cycle == first_accept_cycle(), $sformatf(
                  "%s offered in the first cycle after reset, accepted at %0d, expected %0d",
                  name,
                  txn.accept_cycle,
                  first_accept_cycle()
                  ));
  endfunction

  // WAITS AND REGISTER ACCESS
  task wait_cycles(int count);
    repeat (count) @(posedge vif.clk);
  endtask

  task reset_dut(int cycles = 8);
    reset_left = cycles + 1;
    @(posedge vif.clk);
    sb.new_epoch();
    cov.on_reset();
    producer = 0;
    enable_expected = 0;
    abort_done_expected = 0;
    while (reset_left > 0) @(posedge vif.clk);
    counter_preload.delete();
    counter_raw.delete();
    wdog_cycles = 100_000;
    coal_count = 1;
    coal_timer = 0;
    int_enable = 0;
    row.wdog = wdog_cycles;
    row1.wdog = wdog_cycles;
    cycle_counter_clear = cycle;
  endtask

  task write_reg(bit [11:0] address, bit [31:0] data, bit [3:0] strb = 4'hF, bit no_delay = 0);
    vd_lite_txn txn;
    txn = lite.post(1, address, data, strb, no_delay);
    while (!txn.done) @(posedge vif.clk);
    case (address)
      REG_WDOG_CYCLES: begin
        wdog_cycles = data;
        row.wdog = data;
        row1.wdog = data;
      end
      REG_INT_ENABLE: int_enable = data & 32'hF;
      REG_COAL_COUNT: coal_count = data[15:0];
      REG_COAL_TIMER: coal_timer = data;
      REG_CONTROL: if (strb[0] && data[CONTROL_CLR_COUNTERS]) counter_preload.delete();
      default: ;
    endcase
  endtask

  task read_reg(bit [11:0] address, output bit [31:0] data, input bit no_delay = 0);
    vd_lite_txn txn;
    txn = lite.post(0, address, 0, 0, no_delay);
    while (!txn.done) @(posedge vif.clk);
    data = txn.rdata;
    if (counter_preload.exists(address)) begin
      counter_raw[address] = data;
      data = data - counter_preload[address];
    end
  endtask

  // COUNTER PRELOAD
  // Counter registers read as their count since the preload, so every check of a counter holds
  // as before while the counter itself passes 2^32.
  static function void counter_registers(output bit [11:0] list[$]);
    list.delete();
    for (bit [11:0] address = REG_CNT_BUSY; address <= REG_CNT_SAMPLES; address += 4)
    list.push_back(address);
    for (bit [11:0] address = REG_ERR_BASE; address <= REG_ERR_INTER_SAT; address += 4)
    list.push_back(address);
    for (bit [11:0] address = REG_CNT_ROW1_AR; address <= REG_CNT_ROW1_HOLD; address += 4)
    list.push_back(address);
  endfunction

  static function string counter_name(bit [11:0] address);
    string names[bit [11:0]] = '{
        12'h040: "CNT_BUSY",
        12'h044: "CNT_ROW_AR",
        12'h048: "CNT_ROW_BEATS",
        12'h04C: "CNT_MERGES",
        12'h050: "CNT_BAGS",
        12'h054: "CNT_JOBS",
        12'h058: "CNT_ITEMS",
        12'h05C: "CNT_ROW_HOLD",
        12'h060: "CNT_CACHE_HIT",
        12'h064: "CNT_CACHE_MISS",
        12'h068: "CNT_CACHE_FILL",
        12'h06C: "CNT_CACHE_EVICT",
        12'h070: "CNT_CACHE_FLUSH",
        12'h074: "CNT_TILE_STALL",
        12'h078: "CNT_SAMPLES",
        12'h080: "ERR_BAD_LEN",
        12'h084: "ERR_BAD_OFFSETS",
        12'h088: "ERR_BAD_TABLE",
        12'h08C: "ERR_RANGE",
        12'h090: "ERR_FETCH",
        12'h094: "ERR_ROW",
        12'h098: "ERR_TIMEOUT",
        12'h09C: "ERR_BAD_DESC",
        12'h0A0: "ERR_DESC_FETCH",
        12'h0A4: "ERR_WRITE",
        12'h0A8: "ERR_SAT",
        12'h0AC: "ERR_RECORD",
        12'h0B0: "ERR_INTER_SAT",
        12'h0B4: "ERR_QPARAM",
        12'h0B8: "CNT_DQ_CLAMP",
        12'h0BC: "ERR_BAD_IDS",
        12'h0C0: "CNT_ROW1_AR",
        12'h0C4: "CNT_ROW1_BEATS",
        12'h0C8: "CNT_ROW1_HOLD"
    };
    return names.exists(address) ? names[address] : $sformatf("0x%03h", address);
  endfunction

  // Each slot of the backdoor gets a marker first, so the register that reads it names the
  // slot. Slots that no register reads go back to zero. The engine must be idle.
  task preload_counters(bit [31:0] value);
    bit [11:0] registers[$];
    int slot_of[bit [11:0]];
    bit taken[int];
    bit [31:0] seen;
    wait_cycles(2);
    vd_log::check(counter_slots > 0, "no counter backdoor in this build");
    if (counter_slots == 0) return;
    for (int slot = 0; slot < counter_slots; slot++) counter_deposit[slot] = 32'hC0DE_0000 | slot;
    wait_cycles(2);
    counter_registers(registers);
    foreach (registers[r]) begin
      read_reg(registers[r], seen);
      if (seen[31:16] == 16'hC0DE && seen[15:0] < counter_slots && !taken.exists(seen[15:0])) begin
        slot_of[registers[r]] = seen[15:0];
        taken[seen[15:0]] = 1;
      end else if (cache_kb == 0 && registers[r] inside {[REG_CNT_CACHE_HIT : REG_CNT_CACHE_FLUSH]} &&
                   seen == 0) begin
        vd_log::info($sformatf("%s: no counter at CACHE_KB 0", counter_name(registers[r])));
      end else begin
        vd_log::info($sformatf(
                     "%s reads 0x%08h after the backdoor markers: not preloaded",
                     counter_name(
                         registers[r]
                     ),
                     seen
                     ));
      end
    end
    for (int slot = 0; slot < counter_slots; slot++) begin
      if (!taken.exists(slot)) counter_deposit[slot] = 0;
    end
    foreach (slot_of[address]) begin
      counter_deposit[slot_of[address]] = value;
      counter_preload[address] = value;
    end
    foreach (sat_deposit[address]) sat_deposit.delete(address);
    sat_deposit[REG_ERR_SAT] = value;
    sat_deposit[REG_ERR_INTER_SAT] = value;
    counter_preload[REG_ERR_SAT] = value;
    counter_preload[REG_ERR_INTER_SAT] = value;
    wait_cycles(2);
    foreach (slot_of[address]) expect_reg(address, 0, '1, {counter_name(address), " preloaded"});
    expect_reg(REG_ERR_SAT, 0, '1, "ERR_SAT preloaded");
    expect_reg(REG_ERR_INTER_SAT, 0, '1, "ERR_INTER_SAT preloaded");
    vd_log::info($sformatf(
                 "%0d counters preloaded to 0x%08h, %0d backdoor slots without a register",
                 slot_of.size(),
                 value,
                 counter_slots - slot_of.size()
                 ));
  endtask

  task expect_wrapped_list(string names);
    bit [11:0] registers[$];
    string name;
    counter_registers(registers);
    names = {names, ","};
    for (int i = 0; i < names.len(); i++) begin
      bit found;
      if (names[i] != ",") begin
        name = $sformatf("%s%c", name, names[i]);
        continue;
      end
      found = 0;
      foreach (registers[r]) begin
        if (counter_name(registers[r]) == name) begin
          expect_wrapped(registers[r]);
          found = 1;
        end
      end
      vd_log::check(found, {"no counter named ", name});
      name = "";
    end
  endtask

  // A preloaded counter has wrapped once its last read is below the preload
  task expect_wrapped(bit [11:0] address);
    bit [31:0] count;
    read_reg(address, count);
    vd_log::info($sformatf(
                 "COUNTER %s preload 0x%08h read 0x%08h count %0d",
                 counter_name(
                     address
                 ),
                 counter_preload.exists(
                     address
                 ) ? counter_preload[address] : 0,
                 counter_raw.exists(
                     address
                 ) ? counter_raw[address] : count,
                 count
                 ));
    if (!counter_preload.exists(address)) begin
      vd_log::error($sformatf(
                    "%s was not preloaded, so its wrap is unchecked", counter_name(address)));
      return;
    end
    vd_log::check(
        counter_raw[address] < counter_preload[address], $sformatf(
        "%s did not pass 2^32 (%0d counts since the preload)", counter_name(address), count));
  endtask

  task expect_reg(bit [11:0] address, bit [31:0] expected, bit [31:0] mask = 32'hFFFF_FFFF,
                  string name = "");
    bit [31:0] value;
    read_reg(address, value);
    vd_log::check((value & mask) == (expected & mask), $sformatf(
                  "register 0x%03h %s: got 0x%08h, expected 0x%08h (mask 0x%08h)",
                  address,
                  name,
                  value,
                  expected,
                  mask
                  ));
  endtask

  // RING AND JOBS
  task setup_ring(int log2 = 4, bit enable = 1);
    ring_log2 = log2;
    ring_base = alloc.take(128 << log2, 128, 4096);
    sb.ring_base = ring_base;
    sb.ring_log2 = log2;
    write_reg(REG_RING_BASE_LO, ring_base[31:0]);
    write_reg(REG_RING_BASE_HI, ring_base[63:32]);
    write_reg(REG_RING_LOG2, log2);
    if (wdog_target != wdog_cycles) write_reg(REG_WDOG_CYCLES, wdog_target);
    if (enable) begin
      write_reg(REG_CONTROL, 1 << CONTROL_ENABLE);
      enable_expected = 1;
    end
  endtask

  function vd_job make_job();
    vd_job job = new();
    job.knobs = knobs;
    job.alloc = alloc;
    if (!job.randomize()) vd_log::error("job randomization failed");
    return job;
  endfunction

  function void write_image(vd_job job);
    byte descriptor[128];
    byte table_bytes[32];
    byte bytes[];
    job.pack_desc(descriptor);
    bytes = new[128];
    foreach (descriptor[i]) bytes[i] = descriptor[i];
    mem.host_write(sb.slot_address(job.index), bytes);
    foreach (job.tbl[t]) begin
      if (job.tbl[t].rowwise() && job.tbl[t].beats inside {[1 : 8]}) begin
        vd_ref::note_rowwise(job.tbl[t].base, job.tbl[t].beats, job.tbl[t].nonfinite_pm,
                             job.tbl[t].header_mask);
        if (job.tbl[t].port_rows(1) != 0) begin
          longint unsigned first;
          first = job.tbl[t].base + (longint'(job.row1_offset) << 12);
          vd_ref::note_rowwise_port1(first, first + job.tbl[t].port_rows(1) * 64 * job.tbl[t].beats,
                                     job.tbl[t].beats, job.tbl[t].nonfinite_pm,
                                     job.tbl[t].header_mask);
        end
      end
      job.tbl[t].pack(table_bytes);
      bytes = new[32];
      foreach (table_bytes[i]) bytes[i] = table_bytes[i];
      mem.host_write(job.table_addr + 32 * t, bytes);
    end
    foreach (job.fmap_table[f]) begin
      bit [63:0] entry;
      entry = {
        job.fmap_offset[f], job.fmap_reserved[f], job.fmap_elems[f], job.fmap_beats[f], job.fmap_table[f]
      };
      for (int i = 0; i < 8; i++) mem.host_write_byte(job.fmap_addr + 8 * f + i, entry[8*i+:8]);
    end
    if (job.is_packed()) write_packed(job);
    else begin
      foreach (job.offsets[k]) begin
        for (int i = 0; i < 4; i++)
        mem.host_write_byte(job.offsets_addr + 4 * k + i, job.offsets[k][8*i+:8]);
      end
      foreach (job.ids[n]) begin
        for (int i = 0; i < 8; i++)
        mem.host_write_byte(job.ids_addr + 8 * n + i, job.ids[n][8*i+:8]);
      end
    end
    foreach (job.weights[n]) mem.host_write_byte(job.weights_addr + n, job.weights[n]);
    if (job.dense.size() != 0) mem.host_write(job.dense_addr, job.dense);
    if (job.proj_weights.size() != 0) mem.host_write(job.proj_addr, job.proj_weights);
  endfunction

  // Offset pairs, o[k] in bits 31:0 and b[k] in bits 63:32, and the byte stream
  function void write_packed(vd_job job);
    foreach (job.offsets[k]) begin
      bit [63:0] pair;
      pair = {job.byte_offsets[k], job.offsets[k]};
      for (int i = 0; i < 8; i++) mem.host_write_byte(job.offsets_addr + 8 * k + i, pair[8*i+:8]);
    end
    foreach (job.id_stream[i]) mem.host_write_byte(job.ids_addr + i, job.id_stream[i]);
    mem.note_packed_stream(job.ids_addr, job.ids_addr + job.ids_room);
  endfunction

  // Ring placement without the doorbell
  task submit(vd_job job);
    while (sb.jobs.size() - sb.finished_count() >= (1 << ring_log2) - 1) @(posedge vif.clk);
    job.index = producer;
    producer++;
    write_image(job);
    sb.add_job(job);
    vd_log::debug(job.describe());
  endtask

  task doorbell(bit no_delay = 0);
    sb.visible = sb.jobs.size();
    write_reg(REG_DOORBELL, producer, 4'hF, no_delay);
  endtask

  task run_jobs(int count);
    for (int j = 0; j < count; j++) begin
      vd_job job;
      job = make_job();
      submit(job);
      doorbell();
    end
  endtask

  // Wait until every visible job finished and the engine is idle
  task wait_done(longint timeout = 0);
    bit [31:0] value;
    longint start;
    start = cycle;
    while (sb.finished_count() < sb.visible) begin
      wait_cycles(16);
      if (timeout != 0 && cycle - start > timeout) begin
        vd_log::error(
            $sformatf(
            "%0d of %0d jobs finished after %0d cycles", sb.finished_count(), sb.visible, timeout));
        return;
      end
    end
    wait_idle();
  endtask

  task wait_idle(int limit = 20_000);
    bit [31:0] value;
    longint start;
    start = cycle;
    forever begin
      read_reg(REG_STATUS, value);
      if (value[STATUS_IDLE] && !value[STATUS_BUSY]) break;
      if (cycle - start > limit) begin
        vd_log::error($sformatf(
                      "engine not idle %0d cycles after the last job (STATUS 0x%0h)", limit, value
                      ));
        break;
      end
      wait_cycles(8);
    end
  endtask

  // FINAL CHECKS
  function void check_jobs(bit full = 1);
    foreach (sb.jobs[j]) begin
      if (!sb.jobs[j].checked && j < sb.visible) begin
        sb.check_job(sb.jobs[j], full);
        sb.count_requests(sb.jobs[j]);
      end
    end
  endfunction

  task check_counters();
    bit [31:0] value;
    bit [31:0] hits;
    expect_reg(REG_CNT_ROW_AR, row.ar_count, '1, "CNT_ROW_AR");
    expect_reg(REG_CNT_ROW_BEATS, row.beat_count, '1, "CNT_ROW_BEATS");
    expect_reg(REG_CNT_ROW_HOLD, row.hold_count, '1, "CNT_ROW_HOLD");
    expect_reg(REG_CNT_JOBS, sb.jobs_recorded, '1, "CNT_JOBS");
    expect_reg(REG_CNT_BAGS, sb.bags_written, '1, "CNT_BAGS");
    expect_reg(REG_ERR_BAD_DESC, sb.bad_desc_jobs, '1, "ERR_BAD_DESC");
    expect_reg(REG_ERR_DESC_FETCH, sb.desc_fetch_jobs, '1, "ERR_DESC_FETCH");
    expect_reg(REG_ERR_WRITE, sb.write_err_jobs, '1, "ERR_WRITE");
    expect_reg(REG_ERR_RECORD, sb.record_errors, '1, "ERR_RECORD");
    if (sb.counters_exact) begin
      // Reads of the format counters only in runs with formats, so older cases keep their timing
      for (int c = 0; c < NUM_CAUSES; c++) begin
        if (c == CAUSE_ROW_QPARAM && !sb.formats_seen) continue;
        if (c == CAUSE_BAD_IDS && !sb.packed_seen) continue;
        expect_reg(cause_register(c), sb.cause_count[c], '1, $sformatf("cause %0d counter", c));
      end
      expect_reg(REG_ERR_SAT, sb.sat_total, '1, "ERR_SAT");
    end else if (sb.sat_exact) begin
      expect_reg(REG_ERR_SAT, sb.sat_total, '1, "ERR_SAT");
    end

    // Pooled terms of reads that end with an error or a timeout lie between the bounds
    if (sb.clamps_known && sb.formats_seen) begin
      if (sb.clamps_min == sb.clamps_max) begin
        expect_reg(REG_CNT_DQ_CLAMP, sb.clamps_min, '1, "CNT_DQ_CLAMP");
      end else begin
        read_reg(REG_CNT_DQ_CLAMP, value);
        vd_log::check(value >= sb.clamps_min && value <= sb.clamps_max, $sformatf(
                      "CNT_DQ_CLAMP %0d outside %0d to %0d", value, sb.clamps_min, sb.clamps_max));
      end
    end

    // INTERACTION SATURATION AND DENSE READ ORDER
    if (sb.counters_exact && sb.inter.samples_exact) begin
      expect_reg(REG_ERR_INTER_SAT, sb.inter.saturated, '1, "ERR_INTER_SAT");
    end
    if (sb.inter.dense_reads_checked != 0) begin
      vd_log::info($sformatf(
                   "dense reads checked %0d against %0d rows, most samples before one unwritten %0d",
                   sb.inter.dense_reads_checked,
                   sb.inter.dense_rows_checked,
                   sb.inter.dense_lead_max
                   ));
    end
    if (sb.items_exact && sb.counters_exact)
      expect_reg(REG_CNT_ITEMS, sb.items_expected, '1, "CNT_ITEMS");
    read_reg(REG_CNT_MERGES, value);
    vd_log::info($sformatf(
                 "row reads %0d (%0d split), merges %0d, most outstanding %0d, error beats %0d",
                 row.reads_count,
                 row.ar_count - row.reads_count,
                 value,
                 row.max_outstanding,
                 row.error_beats
                 ));
    vd_log::info($sformatf(
                 "bags %0d: BAD_LEN %0d BAD_OFFSETS %0d BAD_TABLE %0d RANGE %0d FETCH %0d ROW_ERR %0d ROW_TIMEOUT %0d, saturated lanes %0d",
                 sb.bags_written,
                 sb.cause_count[0],
                 sb.cause_count[1],
                 sb.cause_count[2],
                 sb.cause_count[3],
                 sb.cause_count[4],
                 sb.cause_count[5],
                 sb.cause_count[6],
                 sb.sat_total
                 ));
    if (sb.packed_seen) begin
      vd_log::info($sformatf("packed jobs: BAD_IDS %0d, ID stream beats %0d", sb.cause_count[
                             CAUSE_BAD_IDS], mem.stream_beats[STREAM_IDS]));
    end
    if (sb.cause_count[CAUSE_ROW_QPARAM] != 0 || sb.clamps_max != 0) begin
      vd_log::info($sformatf("ROW_QPARAM %0d, clamped terms %0d to %0d",
                             sb.cause_count[CAUSE_ROW_QPARAM], sb.clamps_min, sb.clamps_max));
    end
    // A cache hit answers one request without a read or a merge
    read_reg(REG_CNT_CACHE_HIT, hits);
    begin : cover_cache
      bit [31:0] misses;
      read_reg(REG_CNT_CACHE_MISS, misses);
      cov.on_cache_counts(hits, misses);
      cov.finish_rows();
    end
    begin
      bit [31:0] cache_counts[4];
      for (int c = 0; c < 4; c++) read_reg(REG_CNT_CACHE_HIT + 4 * (c + 1), cache_counts[c]);
      if (hits != 0)
        vd_log::info($sformatf(
                     "cache hits %0d, misses %0d, fills %0d, evictions %0d, flushes %0d",
                     hits,
                     cache_counts[0],
                     cache_counts[1],
                     cache_counts[2],
                     cache_counts[3]
                     ));
      sb.cache.check(hits, cache_counts[0], cache_counts[1], cache_counts[2], cache_counts[3]);
    end
    if (check_merges && sb.counters_exact && sb.items_exact && row.err_ppm == 0 &&
        row1.err_ppm == 0) begin
      longint reads;
      reads = row.reads_count + row1.reads_count;
      vd_log::check(
          reads + value + hits >= sb.requests_min && reads + value + hits <= sb.requests_max,
          $sformatf(
          "row reads %0d plus CNT_MERGES %0d plus CNT_CACHE_HIT %0d outside the %0d to %0d requests",
          reads,
          value,
          hits,
          sb.requests_min,
          sb.requests_max
          ));
    end
    read_reg(REG_CNT_BUSY, value);
    vd_log::check(
        value <= cycle - cycle_counter_clear, $sformatf(
        "CNT_BUSY %0d above the %0d cycles since reset", value, cycle - cycle_counter_clear));
    if (sb.jobs_recorded != 0) vd_log::check(value != 0, "CNT_BUSY is zero after jobs ran");

    // Port 1's counters come last, so the reads before them keep the timing of release 1.2
    expect_reg(REG_CNT_ROW1_AR, row1.ar_count, '1, "CNT_ROW1_AR");
    expect_reg(REG_CNT_ROW1_BEATS, row1.beat_count, '1, "CNT_ROW1_BEATS");
    expect_reg(REG_CNT_ROW1_HOLD, row1.hold_count, '1, "CNT_ROW1_HOLD");
    if (row1.reads_count != 0) begin
      vd_log::info($sformatf(
                   "row reads on port 0 %0d, on port 1 %0d (%0d split), most outstanding on port 1 %0d",
                   row.reads_count,
                   row1.reads_count,
                   row1.ar_count - row1.reads_count,
                   row1.max_outstanding
                   ));
    end
  endtask

  task check_status_and_irq();
    bit [31:0] status;
    bit [31:0] int_status;
    read_reg(REG_STATUS, status);
    vd_log::check_eq("STATUS.BUSY", status[STATUS_BUSY], 0);
    vd_log::check_eq("STATUS.ABORTING", status[STATUS_ABORTING], 0);
    vd_log::check_eq("STATUS.SWEEP", status[STATUS_SWEEP], 0);
    vd_log::check_eq("STATUS.IDLE", status[STATUS_IDLE], 1);
    vd_log::check_eq("STATUS.ENABLED", status[STATUS_ENABLED], enable_expected);
    expect_reg(REG_CONSUMER, {16'd0, producer}, 32'h0000_FFFF, "CONSUMER");
    read_reg(REG_INT_STATUS, int_status);
    if (coal_count <= 1)
      vd_log::check_eq("INT_STATUS.JOB_DONE", int_status[INT_JOB_DONE], sb.any_record);
    vd_log::check_eq("INT_STATUS.JOB_ERROR", int_status[INT_JOB_ERROR], sb.any_error_job);
    vd_log::check_eq("INT_STATUS.ABORT_DONE", int_status[INT_ABORT_DONE], abort_done_expected);
    vd_log::check_eq("INT_STATUS.RECORD_ERR", int_status[INT_RECORD_ERR], sb.record_errors != 0);
    check_irq();
  endtask

  task check_irq();
    bit [31:0] int_status;
    bit [31:0] enables;
    read_reg(REG_INT_STATUS, int_status);
    read_reg(REG_INT_ENABLE, enables);
    wait_cycles(3);
    vd_log::check_eq("irq against INT_STATUS and INT_ENABLE", irq_level,
                     |(int_status & enables & 32'hF));
  endtask

  task final_checks(bit full = 1);
    check_jobs(full);
    sb.check_areas();
    check_counters();
    check_status_and_irq();
    if (knobs.place_mask != 1 << PLACE_PORT0) check_places();
  endtask

  // PLACES
  // A run that draws places must have given good bags of each place the design has a port for,
  // BAD_TABLE bags of each place it has none for, and row reads on each port that a good bag
  // needed.
  function void check_places();
    longint good[4];
    longint bad[4];
    string names[4] = '{"port 0", "port 1", "striped", "bad"};
    foreach (sb.jobs[j]) begin
      vd_job job = sb.jobs[j];
      for (int k = 0; k < job.bags() && k < job.status_words.size(); k++) begin
        int table_number;
        bit [31:0] word;
        table_number = job.fmap_table[k%job.features];
        if (table_number >= job.tables) continue;
        word = job.status_words[k];
        if (word[CAUSE_BAD_TABLE]) bad[job.tbl[table_number].place]++;
        else if (word[NUM_CAUSES-1:0] == 0 && job.offsets[k+1] > job.offsets[k])
          good[job.tbl[table_number].place]++;
      end
    end
    for (int place = 0; place < 4; place++) begin
      if (!knobs.place_mask[place]) continue;
      vd_log::info($sformatf("place %s: %0d good bags with IDs, %0d BAD_TABLE bags", names[place],
                             good[place], bad[place]));
      if (vd_table::bad_place(2'(place))) vd_log::check(bad[place] != 0, {"no BAD_TABLE bag of place ", names[place]});
      else vd_log::check(good[place] != 0, {"no good bag with IDs of place ", names[place]});
    end
    if (good[PLACE_PORT0] + good[PLACE_STRIPED] != 0)
      vd_log::check(row.reads_count != 0, "no row read on port 0");
    if (good[PLACE_PORT1] + good[PLACE_STRIPED] != 0)
      vd_log::check(row1.reads_count != 0, "no row read on port 1");
  endfunction

  function void finish();
    cov.report();
    foreach (vd_cover_hits::hits[name])
    $display("COVER_POINT %s %0d", name, vd_cover_hits::hits[name]);
    $display("checks %0d, failures %0d, cycles %0d", vd_log::checks, vd_log::errors, cycle);
    if (vd_log::errors == 0 && vd_log::checks > 0) $display("TEST PASSED");
    else if (vd_log::checks == 0) $error("no check ran");
    else $display("test failed with %0d failures", vd_log::errors);
    $finish;
  endfunction
endclass
