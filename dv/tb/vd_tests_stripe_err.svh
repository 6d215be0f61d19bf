// ROW PORTS UNDER ERRORS, EXPIRY, ABORT, RESET AND STALLS
typedef class vd_lost_rows;

// Lost reads are found by the row they name, as each port model sees its first burst
class vd_lost_watch extends vd_row_watch;
  vd_lost_rows rows;
  int port;

  function new(vd_lost_rows rows, int port);
    this.rows = rows;
    this.port = port;
  endfunction

  virtual function void on_read(int id, longint unsigned address, longint cycle);
    rows.on_read(port, id, address, cycle);
  endfunction

  virtual function void on_done(int id, longint unsigned address, longint cycle);
  endfunction
endclass

// LOST READS
// A lost row is one whose reads the memory leaves unanswered until the case releases them. The
// row of the n-th first burst on each port is lost, early enough that the other port streams
// for long after it. With pairs wanted, first bursts that leave both ports in the same cycle are
// lost instead, until the pairs are found. Port 0's model runs first in a cycle, so its read is
// already taken when port 1's arrives and is held back after the fact.
class vd_lost_rows;
  localparam int NEVER = 1_000_000_000;  // latency of a lost read, far past any case

  vd_env env;
  int lose_at;  // first burst of each port whose row is lost, 0 for none
  int starts[2];
  int pairs_wanted;
  int pairs;
  longint last_start[2] = '{-1, -1};
  int last_id[2];
  longint unsigned last_address[2];
  longint first_ar[string];  // port/row to the cycle of its first lost read
  longint other_beats[string];  // the other port's beats at that cycle
  string keys[$];

  function new(vd_env env);
    vd_lost_watch watch;
    this.env = env;
    watch = new(this, 0);
    env.row.watch = watch;
    watch = new(this, 1);
    env.row1.watch = watch;
  endfunction

  function vd_row_mem port_model(int port);
    return port != 0 ? env.row1 : env.row;
  endfunction

  static function string key_of(int port, longint unsigned address);
    return $sformatf("%0d/%0h", port, address);
  endfunction

  function bit is_lost(int port, longint unsigned address);
    vd_row_mem port_mem = port_model(port);
    return port_mem.slow.exists(address) && port_mem.slow[address] == NEVER;
  endfunction

  function void lose(int port, longint unsigned address);
    vd_row_mem port_mem = port_model(port);
    port_mem.slow[address] = NEVER;
  endfunction

  function void note_start(int port, longint unsigned address, longint cycle);
    string key = key_of(port, address);
    if (first_ar.exists(key)) return;
    first_ar[key] = cycle;
    other_beats[key] = port_model(1 - port).beat_count;
    keys.push_back(key);
    vd_log::info($sformatf("row port %0d: read of 0x%0h at cycle %0d lost", port, address, cycle));
  endfunction

  function void on_read(int port, int id, longint unsigned address, longint cycle);
    bit meet;
    meet = port == 1 && pairs < pairs_wanted && last_start[0] == cycle;
    if (meet && !is_lost(0, last_address[0]) && !is_lost(1, address)) begin
      hold_taken(0, last_id[0], last_address[0], cycle);
      lose(1, address);
      pairs++;
      vd_log::info($sformatf(
                   "first bursts on both ports at cycle %0d, both lost: port 0 ID %0d at 0x%0h, port 1 ID %0d at 0x%0h",
                   cycle,
                   last_id[0],
                   last_address[0],
                   id,
                   address
                   ));
    end
    starts[port]++;
    if (starts[port] == lose_at) lose(port, address);
    if (is_lost(port, address)) note_start(port, address, cycle);
    last_start[port] = cycle;
    last_id[port] = id;
    last_address[port] = address;
  endfunction

  // A read already given its latency; a split read's second half takes the same
  function void hold_taken(int port, int id, longint unsigned address, longint cycle);
    vd_row_mem port_mem = port_model(port);
    lose(port, address);
    port_mem.read_ready[id] = cycle + NEVER;
    for (int b = 0; b < port_mem.bursts[id].size(); b++)
    port_mem.bursts[id][b].ready = cycle + NEVER;
    note_start(port, address, cycle);
  endfunction

  // Lost reads still waiting for their first beat, on one port
  function int waiting(int port);
    vd_row_mem port_mem = port_model(port);
    int count = 0;
    for (int id = 0; id < 256; id++) begin
      if (port_mem.busy[id] && is_lost(port, port_mem.read_row[id])) count++;
    end
    return count;
  endfunction

  // Every lost read may return at once, and later reads of its row as usual
  function int release_all();
    int released = 0;
    for (int port = 0; port < 2; port++) begin
      vd_row_mem port_mem = port_model(port);
      for (int id = 0; id < 256; id++) begin
        if (!port_mem.busy[id] || !is_lost(port, port_mem.read_row[id])) continue;
        port_mem.read_ready[id] = env.cycle;
        for (int b = 0; b < port_mem.bursts[id].size(); b++) begin
          if (port_mem.bursts[id][b].ready > env.cycle) port_mem.bursts[id][b].ready = env.cycle;
        end
        port_mem.make_eligible(id, env.cycle);
        released++;
      end
      foreach (keys[k]) begin
        int key_port;
        longint unsigned address;
        void'($sscanf(keys[k], "%d/%h", key_port, address));
        if (key_port == port) port_mem.slow.delete(address);
      end
    end
    return released;
  endfunction
endclass

// COMMON PARTS
virtual class vd_test_stripe_err extends vd_test;
  localparam int ABORT_ROW_ARS = 3;  // row ARs a port may still issue once an abort has started
  longint ar_cycles[2][$];  // AR handshakes of each row port

  function new(vd_env env);
    super.new(env);
  endfunction

  function bit two_ports();
    return env.row_ports > 1;
  endfunction

  // A ring that holds every job posted before the doorbell
  static function int ring_for(int jobs);
    int log2 = 3;
    while ((1 << log2) - 1 < jobs) log2++;
    return log2;
  endfunction

  function vd_row_mem port_model(int port);
    return port != 0 ? env.row1 : env.row;
  endfunction

  // Tables on port 0, on port 1 and striped, each job with its own port-1 offset
  function void use_places();
    env.knobs.place_mask = 1 << PLACE_PORT0 | 1 << PLACE_PORT1 | 1 << PLACE_STRIPED;
    env.knobs.row1_kinds = 1 << ROW1_SMALL | 1 << ROW1_ANY;
  endfunction

  function void set_places(vd_job job, int place);
    foreach (job.tbl[t]) job.tbl[t].place = 2'(place);
  endfunction

  // Places 0, 1 and 2 in turn over the job's tables, so every job has each place it has tables for
  function vd_job make_spread_job();
    vd_job job = env.make_job();
    int first = $urandom_range(2);
    foreach (job.tbl[t]) job.tbl[t].place = 2'((first + t) % 3);
    return job;
  endfunction

  // At least three tables, each read by a feature of its own
  function void three_tables();
    if (env.knobs.tables_min < 3) env.knobs.tables_min = 3;
    if (env.knobs.tables_max < env.knobs.tables_min) env.knobs.tables_max = env.knobs.tables_min;
    if (env.knobs.features_min < env.knobs.tables_max)
      env.knobs.features_min = env.knobs.tables_max;
    if (env.knobs.features_max < env.knobs.features_min)
      env.knobs.features_max = env.knobs.features_min;
    env.knobs.one_table_per_feature = 1;
  endfunction

  // AR HANDSHAKES
  // The counts are read at the falling edge, once both models have taken the rising edge, so
  // each handshake is filed under the cycle of its edge.
  task track_ars();
    longint seen[2];
    seen = '{port_model(0).ar_count, port_model(1).ar_count};
    forever begin
      @(negedge env.vif.clk);
      for (int port = 0; port < 2; port++) begin
        longint count = port_model(port).ar_count;
        if (count < seen[port]) seen[port] = 0;
        while (seen[port] < count) begin
          ar_cycles[port].push_back(env.cycle);
          seen[port]++;
        end
      end
    end
  endtask

  function int ars_from(int port, longint cycle);
    int count = 0;
    for (int i = 0; i < ar_cycles[port].size(); i++) if (ar_cycles[port][i] >= cycle) count++;
    return count;
  endfunction

  // The write lands at the edge after its handshake, so an AR at that edge was offered before
  // the abort, and the count starts at the edge after it
  function void check_ars_after_abort();
    longint start;
    start = env.sb.abort_lo + 2 + 2;
    for (int port = 0; port < env.row_ports; port++) begin
      vd_log::info($sformatf("MEASURE row%0d_ars_once_aborting %0d", port, ars_from(port, start)));
      vd_log::check(ars_from(port, start) <= ABORT_ROW_ARS, $sformatf(
                    "row port %0d: %0d ARs from cycle %0d, after the abort started, above %0d",
                    port,
                    ars_from(
                        port, start
                    ),
                    start,
                    ABORT_ROW_ARS
                    ));
    end
  endfunction

  // No row AR waits on either port once the engine is idle
  task check_ports_quiet(int cycles);
    longint ars[2];
    ars = '{env.row.ar_count, env.row1.ar_count};
    for (int i = 0; i < cycles; i++) begin
      @(posedge env.vif.clk);
      for (int port = 0; port < env.row_ports; port++) begin
        if (port_model(port).previous.arvalid) begin
          vd_log::error(
              $sformatf(
              "row port %0d: ARVALID high %0d cycles after ABORT_DONE with ENABLE clear", port, i));
          return;
        end
      end
    end
    vd_log::check_eq("row port 0 ARs after ABORT_DONE", env.row.ar_count - ars[0], 0);
    vd_log::check_eq("row port 1 ARs after ABORT_DONE", env.row1.ar_count - ars[1], 0);
  endtask

  // Jobs fetched before the abort and without a record then must record ABORTED
  function int aborted_jobs();
    int count = 0;
    foreach (env.sb.jobs[j]) begin
      vd_job job = env.sb.jobs[j];
      bit [31:0] result;
      if (!job.record_seen || job.record_aw_cycle <= env.sb.abort_hi) continue;
      if (job.desc_ar_cycle > env.sb.abort_lo) continue;
      result = env.mem.read32((job.record_addr & ~64'h1F) + 4);
      vd_log::check_eq($sformatf("job %0d record result after the abort", job.index), result[7:0],
                       RESULT_ABORTED);
      count++;
    end
    return count;
  endfunction

  // Every beat of some rows, or the last beat alone, answered with SLVERR or DECERR
  function int poison(vd_row_mem port_mem, int one_in);
    longint unsigned rows[$];
    int count = 0;
    foreach (port_mem.row_expect[address]) rows.push_back(address);
    foreach (rows[i]) begin
      int beats;
      if ($urandom_range(one_in - 1) != 0 && i >= 2) continue;
      beats = port_mem.row_expect[rows[i]];
      if ($urandom_range(1)) begin
        for (int b = 0; b < beats; b++)
        port_mem.poison[rows[i]+64*b] = (b % 2) ? RESP_DECERR : RESP_SLVERR;
      end else begin
        port_mem.poison[rows[i]+64*(beats-1)] = $urandom_range(1) ? RESP_SLVERR : RESP_DECERR;
      end
      count++;
    end
    return count;
  endfunction
endclass

// POISONED ROWS ON ONE PORT OR BOTH
// +POISON_PORTS names the ports with poisoned rows, one bit a port. Every read of a poisoned row
// fails alike, so every bag that asked for it gets ROW_ERR and the others stay bit-exact.
class vd_test_ports_poison extends vd_test_stripe_err;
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
    three_tables();
    use_places();
    env.row.lat_min = 40;
    env.row.lat_max = 200;
  endfunction

  virtual task body();
    int ports;
    int poisoned[2];
    ports = env.arg("POISON_PORTS", 3);
    env.setup_ring(ring_for(env.arg("JOBS", 3)));
    for (int j = 0; j < env.arg("JOBS", 3); j++) env.submit(make_spread_job());
    for (int port = 0; port < 2; port++) begin
      poisoned[port] = ports[port] ? poison(port_model(port), 12) : 0;
    end
    vd_log::info($sformatf("poisoned rows: %0d on port 0, %0d on port 1", poisoned[0], poisoned[1]
                 ));
    env.doorbell();
    env.wait_done();
    env.final_checks();

    vd_log::info(
        $sformatf(
        "error beats: %0d on port 0, %0d on port 1", env.row.error_beats, env.row1.error_beats));
    vd_log::check(env.sb.cause_count[CAUSE_ROW_ERR] != 0, "no ROW_ERR bag");
    for (int port = 0; port < env.row_ports; port++) begin
      if (ports[port]) begin
        vd_log::check(port_model(port).error_beats != 0, $sformatf(
                      "row port %0d: no error beat taken", port));
      end else begin
        vd_log::check_eq($sformatf("row port %0d error beats", port), port_model(port).error_beats,
                         0);
      end
    end
  endtask
endclass

// LOST READS
// A row on each port whose reads the memory never answers (+LOST_AT names the first burst), or
// with +PAIRS the reads whose first bursts leave both ports in the same cycle. Every job must
// finish while the lost reads are still unanswered, so each must have expired, and the other
// port must have taken beats meanwhile. The reads are then answered, the engine drains them and
// every bag is checked.
class vd_test_ports_lost extends vd_test_stripe_err;
  vd_lost_rows lost;

  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.knobs.samples_min = 6;
    env.knobs.samples_max = 8;
    env.knobs.features_min = 6;
    env.knobs.features_max = 6;
    env.knobs.tables_min = 3;
    env.knobs.tables_max = 3;
    env.knobs.one_table_per_feature = 1;
    env.knobs.len_min = 8;
    env.knobs.len_max = 20;
    env.knobs.oor_pct = 0;
    use_places();
    env.row.lat_min = 40;
    env.row.lat_max = 160;
    env.wdog_target = env.arg("WDOG", 2000);
    env.max_cycles  = 1_000_000;

    // ARREADY stalls let both AR queues hold reads, so their first bursts can meet
    if (env.arg("PAIRS", 0) != 0) begin
      env.knobs.place_mask = 1 << PLACE_STRIPED;
      env.row.ar_stall_pct = 50;
      env.row.ar_stall_run = 6;
    end
  endfunction

  virtual task body();
    longint start;
    longint done_cycle;
    int held[2];
    int released;
    lost = new(env);
    lost.pairs_wanted = env.arg("PAIRS", 0);
    lost.lose_at = lost.pairs_wanted != 0 ? 0 : env.arg("LOST_AT", 8);
    env.setup_ring(ring_for(env.arg("JOBS", 3)));
    for (int j = 0; j < env.arg("JOBS", 3); j++) begin
      env.submit(lost.pairs_wanted != 0 ? env.make_job() : make_spread_job());
    end
    env.doorbell();

    // EXPIRY
    start = env.cycle;
    while (env.sb.finished_count() < env.sb.visible && env.cycle - start < 400_000) begin
      env.wait_cycles(16);
    end
    done_cycle = env.cycle;
    vd_log::check(
        env.sb.finished_count() == env.sb.visible, $sformatf(
        "%0d of %0d jobs finished with reads lost", env.sb.finished_count(), env.sb.visible));
    held = '{lost.waiting(0), lost.waiting(1)};
    vd_log::info($sformatf(
                 "jobs done at cycle %0d with %0d lost reads on port 0 and %0d on port 1 unanswered",
                 done_cycle,
                 held[0],
                 held[1]
                 ));
    vd_log::check(lost.keys.size() != 0, "no lost row was read");
    if (lost.pairs_wanted != 0) begin
      vd_log::check(
          lost.pairs == lost.pairs_wanted, $sformatf(
          "%0d of %0d cycles with first bursts on both ports found", lost.pairs, lost.pairs_wanted
          ));
    end
    foreach (lost.keys[k]) begin
      int port;
      longint unsigned address;
      longint beats;
      void'($sscanf(lost.keys[k], "%d/%h", port, address));
      beats = port_model(1 - port).beat_count - lost.other_beats[lost.keys[k]];
      vd_log::info($sformatf(
                   "row port %0d: row 0x%0h lost at cycle %0d, %0d cycles before the last record",
                   port,
                   address,
                   lost.first_ar[lost.keys[k]],
                   done_cycle - lost.first_ar[lost.keys[k]]
                   ));
      if (two_ports()) begin
        vd_log::info($sformatf("MEASURE lost_row%0d_other_port_beats %0d", port, beats));
        vd_log::check(beats != 0, $sformatf(
                      "row port %0d took no beat while the read of 0x%0h on port %0d was lost",
                      1 - port,
                      address,
                      port
                      ));
      end
    end
    for (int port = 0; port < env.row_ports; port++) begin
      vd_log::check(held[port] != 0, $sformatf(
                    "row port %0d: no lost read outstanding when the jobs finished", port));
    end

    // LATE ANSWERS
    released = lost.release_all();
    vd_log::info($sformatf("%0d lost reads answered from cycle %0d", released, env.cycle));
    env.wait_idle();
    env.check_merges = 0;
    env.final_checks();
    vd_log::check(env.sb.cause_count[CAUSE_ROW_TIMEOUT] != 0, "no ROW_TIMEOUT bag");
  endtask
endclass

// ABORT WITH BOTH PORTS BUSY
// "queues": striped tables, ARREADY low on both ports from the doorbell until the AR queues have
// filled, then the abort, and ARREADY back 100 cycles later. "slices": hot rows of large fan-out hold the beat
// path, and the abort comes in a cycle in which both ports hold a beat with RREADY low. In both,
// at most three ARs may leave each port once the abort has started, and the next job must be
// bit-exact.
class vd_test_ports_abort extends vd_test_stripe_err;
  string variant;

  function new(vd_env env, string variant);
    super.new(env);
    this.variant = variant;
  endfunction

  virtual function void configure();
    env.knobs.samples_min = 12;
    env.knobs.samples_max = 12;
    env.knobs.features_min = 8;
    env.knobs.features_max = 8;
    env.knobs.tables_min = 4;
    env.knobs.tables_max = 4;
    env.knobs.len_min = 12;
    env.knobs.len_max = 24;
    env.knobs.oor_pct = 0;
    env.knobs.hashed_pct = 100;
    env.knobs.rows_mask = 1 << 1 | 1 << 3;
    env.knobs.beats_max = 4;
    use_places();
    env.row.lat_min = 100;
    env.row.lat_max = 300;
    env.max_cycles  = 1_000_000;
    if (variant == "slices") begin
      env.knobs.samples_min = 24;
      env.knobs.samples_max = 24;
      env.knobs.features_min = 4;
      env.knobs.features_max = 4;
      env.knobs.tables_min = 2;
      env.knobs.tables_max = 2;
      env.knobs.len_min = 16;
      env.knobs.len_max = 32;
      env.knobs.beats_min = 4;
      env.knobs.beats_max = 8;
      env.knobs.hot_pct = 85;
      env.knobs.hot_count = 4;
      env.row.lat_min = 40;
      env.row.lat_max = 120;
    end
    three_tables();

    // Issue stops at the first read whose queue is full, so only striped tables fill both
    if (variant == "queues") begin
      env.knobs.place_mask = two_ports() ? 1 << PLACE_STRIPED : 1 << PLACE_PORT0;
    end
  endfunction

  // ARREADY low on every port for the hold, then the abort with ARREADY back later
  task abort_with_queues_full();
    int hold;
    int longest[2];
    longint released_at;
    hold = env.arg("HOLD", 2000);
    env.row.ar_block = 1;
    env.row1.ar_block = two_ports();
    env.doorbell();
    longest = '{0, 0};
    repeat (hold) begin
      @(posedge env.vif.clk);
      for (int port = 0; port < 2; port++) begin
        if (port_model(port).ar_wait > longest[port]) longest[port] = port_model(port).ar_wait;
      end
    end
    for (int port = 0; port < env.row_ports; port++) begin
      vd_log::check(longest[port] >= hold / 2, $sformatf(
                    "row port %0d: ARREADY low for %0d cycles, but no AR waited longer than %0d",
                    port,
                    hold,
                    longest[port]
                    ));
    end
    released_at = -1;
    fork
      abort_and_wait();
      begin
        env.wait_cycles(env.arg("RELEASE", 100));
        env.row.ar_block = 0;
        env.row1.ar_block = 0;
        released_at = env.cycle;
      end
    join
    vd_log::check(released_at > env.sb.abort_lo + 3, $sformatf(
                  "ARREADY back at cycle %0d, before the abort took effect at %0d",
                  released_at,
                  env.sb.abort_lo + 3
                  ));
  endtask

  // Abort in the first cycle in which every port holds a beat that the engine does not take
  task abort_with_beats_held();
    longint start;
    longint holds[2];
    bit found;
    env.doorbell();
    start = env.cycle;
    holds = '{env.row.hold_count, env.row1.hold_count};
    found = 0;
    while (!found && env.cycle - start < 50_000) begin
      @(negedge env.vif.clk);
      found = 1;
      for (int port = 0; port < env.row_ports; port++) begin
        if (port_model(port).hold_count == holds[port]) found = 0;
        holds[port] = port_model(port).hold_count;
      end
    end
    vd_log::check(found, "no cycle with a beat held on every row port");
    vd_log::info($sformatf(
                 "abort at cycle %0d with beats held on %0d ports, %0d row reads outstanding",
                 env.cycle,
                 env.row_ports,
                 env.reads_outstanding()
                 ));
    abort_and_wait();
  endtask

  virtual task body();
    fork
      track_ars();
    join_none
    env.setup_ring(3);
    for (int j = 0; j < 3; j++)
      env.submit(variant == "queues" ? env.make_job() : make_spread_job());
    if (variant == "queues") abort_with_queues_full();
    else abort_with_beats_held();
    check_ars_after_abort();
    vd_log::check(aborted_jobs() != 0, "no job recorded ABORTED");
    check_ports_quiet(1000);

    // A new job after the abort, on fresh tables
    env.row.lat_min  = 20;
    env.row.lat_max  = 80;
    env.row1.lat_min = 20;
    env.row1.lat_max = 80;
    enable();
    env.submit(make_spread_job());
    env.doorbell();
    env.wait_done();
    env.final_checks();
  endtask
endclass

// RESET PULSES WITH BOTH PORTS BUSY
// Pulses of 1, 2 and 3 edges while reads are outstanding and beats flow on both ports, each with
// an ID read and a doorbell in the first cycle after it. The environment checks every cycle
// that both row ports hold ARVALID and RREADY low from the first edge that samples the reset to
// the second edge after it rises. After each pulse nothing may leave a master port while ENABLE
// is clear, no row AR may name a row of the run before, and the doorbell's job must run once the
// ring is set and ENABLE written. With +RESET_AFTER_RECORD each pulse waits for the first job's
// record, so CONSUMER is not zero when it comes.
class vd_test_ports_reset extends vd_test_stripe_err;
  vd_lite_txn id_read;
  vd_lite_txn bell;

  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.knobs.samples_min = 8;
    env.knobs.samples_max = 8;
    env.knobs.features_min = 4;
    env.knobs.features_max = 4;
    env.knobs.len_min = 6;
    env.knobs.len_max = 12;
    env.knobs.oor_pct = 0;
    three_tables();
    use_places();
    env.row.lat_min = 100;
    env.row.lat_max = 300;
  endfunction

  // The accesses are posted in the time step the pulse is set, so the driver holds them for
  // the reset whichever process runs first at the edge
  task pulse(int edges);
    @(posedge env.vif.clk);
    env.reset_left = edges + 1;
    id_read = env.lite.post(0, REG_ID, 0, 0, 1);
    bell = env.lite.post(1, REG_DOORBELL, 1, 4'hF, 1);
    while (env.reset_left > 0) @(posedge env.vif.clk);
    vd_log::info($sformatf("rst_n low at %0d edges up to cycle %0d", edges, env.release_cycle));

    // HOST STATE OF THE NEW RUN
    env.sb.new_epoch();
    env.cov.on_reset();
    env.producer = 0;
    env.enable_expected = 0;
    env.abort_done_expected = 0;
    env.counter_preload.delete();
    env.counter_raw.delete();
    env.wdog_cycles = 100_000;
    env.row.wdog = env.wdog_cycles;
    env.row1.wdog = env.wdog_cycles;
    env.coal_count = 1;
    env.coal_timer = 0;
    env.int_enable = 0;
    env.cycle_counter_clear = env.cycle;
  endtask

  // Reads outstanding and beats taken lately on every port
  task wait_both_busy();
    longint start;
    longint beats[2];
    bit busy;
    start = env.cycle;
    busy  = 0;
    while (!busy && env.cycle - start < 20_000) begin
      beats = '{env.row.beat_count, env.row1.beat_count};
      env.wait_cycles(32);
      busy = 1;
      for (int port = 0; port < env.row_ports; port++) begin
        if (port_model(port).outstanding < 2 || port_model(port).beat_count == beats[port])
          busy = 0;
      end
    end
    vd_log::check(busy, "row ports not all busy before the reset");
    env.wait_cycles($urandom_range(48, 0));
  endtask

  virtual task body();
    vd_row_fence fences[2];
    for (int edges = 1; edges <= RESET_DEPTH + 1; edges++) begin
      vd_job job;
      env.row.watch = null;
      env.row1.watch = null;
      env.row.lat_min = 100;
      env.row.lat_max = 300;
      env.row1.lat_min = 100;
      env.row1.lat_max = 300;
      env.setup_ring(3);
      for (int j = 0; j < 3; j++) env.submit(make_spread_job());
      env.doorbell();
      if (env.arg("RESET_AFTER_RECORD", 0) != 0) begin
        while (env.sb.finished_count() == 0) env.wait_cycles(4);
      end
      wait_both_busy();
      vd_log::info($sformatf(
                   "reset with %0d reads outstanding on port 0 and %0d on port 1",
                   env.row.outstanding,
                   env.row1.outstanding
                   ));
      fences[0] = new(env.row.row_expect);
      fences[1] = new(env.row1.row_expect);
      pulse(edges);

      // FIRST CYCLE AFTER THE RESET
      while ((!id_read.done || !bell.done) && env.cycle - env.release_cycle < 200)
      @(posedge env.vif.clk);
      vd_log::check(id_read.done && bell.done, "first-cycle accesses unanswered after the reset");
      env.check_first_accept(id_read, "ID read");
      env.check_first_accept(bell, "doorbell");
      vd_log::check_eq("ID read in the first cycle after reset", id_read.rdata, ID_VALUE);
      env.wait_cycles(env.num_reads + RESET_DEPTH + 48);
      vd_log::check(env.master_offers == 0, $sformatf(
                    "%0d cycles with a VALID on a master port after the reset, ENABLE clear",
                    env.master_offers
                    ));
      env.expect_reg(REG_STATUS, 1 << STATUS_IDLE, 32'h1F, "STATUS after the sweep");
      env.expect_reg(REG_CONSUMER, 0, '1, "CONSUMER after reset");
      env.expect_reg(REG_DOORBELL, 1, 32'hFFFF, "DOORBELL written in the first cycle");

      // THE DOORBELL'S JOB
      env.row.watch = fences[0];
      env.row1.watch = fences[1];
      env.row.lat_min = 20;
      env.row.lat_max = 60;
      env.row1.lat_min = 20;
      env.row1.lat_max = 60;
      env.setup_ring(3, 0);
      job = make_spread_job();
      env.submit(job);
      env.sb.visible = 1;
      enable();
      env.wait_done(100_000);
      env.final_checks();
      vd_log::info($sformatf(
                   "row ARs of the run before the reset: %0d on port 0, %0d on port 1",
                   fences[0].stale,
                   fences[1].stale
                   ));
    end
  endtask
endclass

// PORT 1 STALLED
// ARREADY low ("ar") or RVALID withheld ("r") on port 1 for +HOLD cycles while three jobs run:
// the first on port 0 alone, the second with a table on port 1 and one striped, the third on
// port 0 again. The first job's bags are all ahead of any port-1 read, so they must complete
// during the stall. The case reports port 0's beats a cycle during the stall and how long each
// later job takes to finish once the stall ends.
class vd_test_ports_stall extends vd_test_stripe_err;
  string variant;

  function new(vd_env env, string variant);
    super.new(env);
    this.variant = variant;
  endfunction

  virtual function void configure();
    env.knobs.samples_min = 8;
    env.knobs.samples_max = 8;
    env.knobs.features_min = 6;
    env.knobs.features_max = 6;
    env.knobs.tables_min = 3;
    env.knobs.tables_max = 3;
    env.knobs.one_table_per_feature = 1;
    env.knobs.len_min = 8;
    env.knobs.len_max = 16;
    env.knobs.oor_pct = 0;
    use_places();
    env.row.lat_min = 40;
    env.row.lat_max = 120;
    env.max_cycles  = 1_000_000;
  endfunction

  task stall_port1(bit on);
    if (variant == "ar") env.row1.ar_block = on;
    else begin
      env.row1.r_stall_pct = on ? 100 : 0;
      env.row1.r_stall_run = 1;
    end
  endtask

  virtual task body();
    vd_job jobs[3];
    int hold;
    longint start;
    longint released;
    longint beats_start;
    longint last_beat;
    int longest_ar_wait;
    hold = env.arg("HOLD", 4000);
    env.setup_ring(3);
    for (int j = 0; j < 3; j++) begin
      jobs[j] = env.make_job();
      set_places(jobs[j], PLACE_PORT0);
    end
    jobs[1].tbl[0].place = PLACE_PORT1;
    jobs[1].tbl[1].place = PLACE_STRIPED;
    foreach (jobs[j]) env.submit(jobs[j]);

    // STALL
    stall_port1(1);
    env.doorbell();
    start = env.cycle;
    beats_start = env.row.beat_count;
    last_beat = -1;
    longest_ar_wait = 0;
    while (env.cycle - start < hold) begin
      longint beats = env.row.beat_count;
      @(posedge env.vif.clk);
      if (env.row.beat_count != beats) last_beat = env.cycle;
      if (env.row1.ar_wait > longest_ar_wait) longest_ar_wait = env.row1.ar_wait;
    end
    released = env.cycle;
    vd_log::info($sformatf(
                 "MEASURE stall_%s_port0_beats_per_cycle %.4f (%0d beats in %0d cycles, the last at %0d)",
                 variant,
                 real'(env.row.beat_count - beats_start) / real'(hold),
                 env.row.beat_count - beats_start,
                 hold,
                 last_beat - start
                 ));
    vd_log::check(env.row.beat_count != beats_start, "port 0 took no beat during the stall");
    vd_log::check(jobs[0].record_seen && jobs[0].record_aw_cycle < released, $sformatf(
                  "job %0d, on port 0 alone and ahead of every port-1 read, not done in the stall",
                  jobs[0].index
                  ));
    if (two_ports()) begin
      if (variant == "ar") begin
        vd_log::check(longest_ar_wait >= hold / 2, $sformatf(
                      "no AR waited on port 1 for half the stall (longest %0d)", longest_ar_wait));
      end else begin
        vd_log::check(env.row1.outstanding != 0,
                      "no read outstanding on port 1 at the stall's end");
      end
      vd_log::check(!jobs[1].record_seen, $sformatf(
                    "job %0d finished during the stall, though it reads port 1", jobs[1].index));
    end

    // AFTER THE STALL
    stall_port1(0);
    env.wait_done();
    for (int j = 1; j < 3; j++) begin
      vd_log::info(
          $sformatf(
          "MEASURE stall_%s_job%0d_done_after %0d", variant, j, jobs[j].record_aw_cycle - released
          ));
    end
    env.final_checks();
  endtask
endclass

// THE ERROR WORKLOAD ON BOTH PORTS
// The error workload of the performance targets with tables on port 0, on port 1 and striped:
// row errors drawn on each port's beats and poisoned rows on each port, malformed bags, and an
// abort under traffic
class vd_test_ports_error_workload extends vd_test_error_workload;
  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    env.knobs.place_mask = 1 << PLACE_PORT0 | 1 << PLACE_PORT1 | 1 << PLACE_STRIPED;
    env.knobs.row1_kinds = 1 << ROW1_SMALL | 1 << ROW1_ANY;
  endfunction

  function void poison(vd_row_mem port_mem);
    longint unsigned rows[$];
    foreach (port_mem.row_expect[address]) rows.push_back(address);
    foreach (rows[i]) begin
      if ($urandom_range(199) == 0)
        port_mem.poison[rows[i]] = $urandom_range(1) ? RESP_SLVERR : RESP_DECERR;
    end
  endfunction

  virtual task body();
    env.setup_ring(vd_test_stripe_err::ring_for(env.arg("JOBS", 6)));
    for (int j = 0; j < env.arg("JOBS", 6); j++) env.submit(env.make_job());
    poison(env.row);
    poison(env.row1);
    env.doorbell();
    while (env.sb.finished_count() < 4) env.wait_cycles(64);
    abort_and_wait();
    enable();
    env.wait_done();
    env.final_checks();
    vd_log::info(
        $sformatf(
        "error beats: %0d on port 0, %0d on port 1", env.row.error_beats, env.row1.error_beats));
    vd_log::check(env.sb.cause_count[CAUSE_BAD_LEN] + env.sb.cause_count[CAUSE_BAD_OFFSETS] != 0,
                  "no malformed bag");
    vd_log::check(env.sb.cause_count[CAUSE_ROW_ERR] != 0, "no ROW_ERR bag");
    vd_log::check(env.row.error_beats != 0, "row port 0: no error beat taken");
    if (env.row_ports > 1)
      vd_log::check(env.row1.error_beats != 0, "row port 1: no error beat taken");
  endtask
endclass

// EVERY PLACE
// One table of each place, each read by its own features, with CONFIG2 read first. A place the
// build has no port for must make every bag of its features BAD_TABLE, the others never.
class vd_test_ports_places extends vd_test_stripe_err;
  function new(vd_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.knobs.samples_min = 4;
    env.knobs.samples_max = 6;
    env.knobs.features_min = 8;
    env.knobs.features_max = 8;
    env.knobs.tables_min = 4;
    env.knobs.tables_max = 4;
    env.knobs.one_table_per_feature = 1;
    env.knobs.empty_pct = 0;
    env.knobs.len_min = 1;
    env.knobs.len_max = 12;
    env.knobs.oor_pct = 0;
    env.knobs.row1_kinds = 1 << ROW1_ZERO | 1 << ROW1_SMALL | 1 << ROW1_TOP;
  endfunction

  virtual task body();
    longint bad [4];
    longint good[4];
    env.expect_reg(REG_CONFIG2, env.row_ports, '1, "CONFIG2");
    env.setup_ring(3);
    for (int j = 0; j < env.arg("JOBS", 3); j++) begin
      vd_job job = env.make_job();
      foreach (job.tbl[t]) job.tbl[t].place = 2'((t + j) % 4);
      env.submit(job);
      env.doorbell();
    end
    env.wait_done();
    env.final_checks();

    // BAD_TABLE BY PLACE
    foreach (env.sb.jobs[j]) begin
      vd_job job = env.sb.jobs[j];
      for (int k = 0; k < job.bags() && k < job.status_words.size(); k++) begin
        int place;
        bit expect_bad;
        place = job.tbl[job.fmap_table[k%job.features]].place;
        expect_bad = place == PLACE_BAD || (env.row_ports == 1 && place != PLACE_PORT0);
        vd_log::check_eq($sformatf("job %0d bag %0d of place %0d BAD_TABLE", job.index, k, place),
                         job.status_words[k][CAUSE_BAD_TABLE], expect_bad);
        if (job.status_words[k][CAUSE_BAD_TABLE]) bad[place]++;
        else good[place]++;
      end
    end
    for (int place = 0; place < 4; place++) begin
      vd_log::info($sformatf(
                   "place %0d: %0d good bags, %0d BAD_TABLE bags", place, good[place], bad[place]));
      vd_log::check(good[place] + bad[place] != 0, $sformatf("no bag of place %0d", place));
    end
    if (env.row_ports == 1) vd_log::check_eq("row port 1 ARs", env.row1.ar_count, 0);
    else vd_log::check(env.row1.ar_count != 0, "no row AR on port 1");
  endtask
endclass

function vd_test make_stripe_err_test(string name, vd_env env);
  vd_test_ports_poison poison;
  vd_test_ports_lost lost;
  vd_test_ports_abort abort_test;
  vd_test_ports_reset reset_test;
  vd_test_ports_stall stall;
  vd_test_ports_error_workload workload;
  vd_test_ports_places places;
  case (name)
    "ports_poison": begin
      poison = new(env);
      return poison;
    end
    "ports_lost": begin
      lost = new(env);
      return lost;
    end
    "ports_abort_queues", "ports_abort_slices": begin
      abort_test = new(env, name.substr(12, name.len() - 1));
      return abort_test;
    end
    "ports_reset": begin
      reset_test = new(env);
      return reset_test;
    end
    "ports_stall_ar", "ports_stall_r": begin
      stall = new(env, name.substr(12, name.len() - 1));
      return stall;
    end
    "ports_error_workload": begin
      workload = new(env);
      return workload;
    end
    "ports_places": begin
      places = new(env);
      return places;
    end
    default: return null;
  endcase
endfunction
