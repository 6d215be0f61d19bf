  // DIRECTED HELPERS
  int expect_due;  // expectations are armed only once the cache is quiet

  task automatic send_rows(job_c job, int table_id, bit [31:0] rows[$], bit expect_hit,
                           bit expect_miss, int group = 4);
    for (int i = 0; i < rows.size(); i++) begin
      send(job, table_id, rows[i], expect_hit, expect_miss);
      if (expect_hit) expected_hits++;
      if (expect_miss) expected_misses++;
      if ((i + 1) % group == 0) wait_quiet();
    end
    wait_quiet();
  endtask

  function automatic request_c last_request();
    return send_q[$];
  endfunction

  task automatic wait_state(request_c request, int state);
    while (request.state != state) @(posedge clk);
  endtask

  // MASKS
  // Rows of the one-way, two-way and bypassed tables share their sets, and disjoint masks keep
  // them apart.
  task automatic directed_masks();
    job_c      job;
    bit [31:0] rows_one[$];
    bit [31:0] rows_two[$];
    bit [31:0] rows_pair[$];
    bit [31:0] rows_zero[$];
    bit [31:0] found[$];
    int        line;
    $display("%0d: masks", cycle);
    job = new_job(5);
    job.tables[0] = new_table(2, 4'h0);
    job.tables[1] = new_table(2, 4'h1);
    job.tables[2] = new_table(1, 4'h2);
    job.tables[3] = new_table(2, 4'hC);
    job.tables[4] = new_table(8, 4'hF);
    job.tables[4].valid = 0;
    load_job(job, 0);
    line = line_of(job);
    if (line != 2) fail("mask job line length");
    rows_apart(1, line, 6, rows_one);
    foreach (rows_one[i]) begin
      rows_in_set(2, line, set_of(1, rows_one[i], line), 1, found);
      rows_two.push_back(found[0]);
      rows_in_set(3, line, set_of(1, rows_one[i], line), 2, found);
      rows_pair.push_back(found[0]);
      rows_pair.push_back(found[1]);
      rows_zero.push_back(rows_one[i]);
    end
    send_rows(job, 0, rows_zero, 0, 1);
    send_rows(job, 1, rows_one, 0, 1);
    send_rows(job, 2, rows_two, 0, 1);
    send_rows(job, 3, rows_pair, 0, 1);
    send_rows(job, 0, rows_zero, 0, 1);
    send_rows(job, 1, rows_one, 1, 0);
    send_rows(job, 2, rows_two, 1, 0);
    send_rows(job, 3, rows_pair, 1, 0);
  endtask

  // EVICTION AGAINST PINNED HITS
  task automatic directed_pinned();
    job_c      job;
    bit [31:0] rows[$];
    bit [31:0] first[$];
    bit [31:0] second[$];
    bit [31:0] others[$];
    request_c  request;
    int        line;
    $display("%0d: pinned", cycle);
    job = new_job(1);

    // eight beats outlast the hit output buffer, so a held hit keeps its pin
    job.tables[0] = new_table(8, 4'hF);
    load_job(job, 0);
    line = line_of(job);

    // two of four lines pinned, fills of the same set take the other two ways
    rows_in_set(0, line, 5, 8, rows);
    first = rows[0:3];
    send_rows(job, 0, first, 0, 1);
    hb_hold = 1;
    send(job, 0, rows[0], 1, 0);
    send(job, 0, rows[1], 1, 0);
    expected_hits += 2;
    for (int i = 4; i < 8; i++) begin
      send(job, 0, rows[i], 0, 1);
      expected_misses++;
      request = last_request();
      wait_state(request, REQ_MISS);
      wait_cycles(60);
    end
    hb_hold = 0;
    wait_quiet();
    second = rows[0:1];
    send_rows(job, 0, second, 1, 0);

    // every line pinned, no fill of the set is allocated
    rows_in_set(0, line, 9, 8, rows);
    first = rows[0:3];
    others = rows[4:7];
    send_rows(job, 0, first, 0, 1);
    hb_hold = 1;
    foreach (first[i]) begin
      send(job, 0, first[i], 1, 0);
      expected_hits++;
    end
    foreach (others[i]) begin
      send(job, 0, others[i], 0, 1);
      expected_misses++;
      request = last_request();
      wait_state(request, REQ_MISS);
      wait_cycles(60);
    end
    hb_hold = 0;
    wait_quiet();
    send_rows(job, 0, first, 1, 0);
  endtask

  // VICTIM AGAINST A LOOKUP IN FLIGHT
  // One way only. Row A is resident, row B of the same set has its read open, and B's first
  // beat is released d cycles after A's lookup is offered, for d across the compare window.
  task automatic directed_victim_timing();
    job_c      job;
    bit [31:0] rows[$];
    bit [31:0] single[$];
    request_c  lookup;
    request_c  fill;
    int        line;
    int        hit_offsets;
    int        miss_offsets;
    entry_c    entry;
    $display("%0d: victim timing", cycle);
    job = new_job(1);
    job.tables[0] = new_table(8, 4'h1);
    load_job(job, 0);
    line = line_of(job);
    hit_offsets  = 0;
    miss_offsets = 0;
    for (int d = -5; d < 8; d++) begin
      rows_in_set(0, line, 20 + d, 2, rows);
      single = rows[0:0];
      send_rows(job, 0, single, 0, 0);

      hold_new_entries = 1;
      send(job, 0, rows[1], 0, 1);
      fill = last_request();
      wait_state(fill, REQ_MISS);
      wait_cycles(4);
      hold_new_entries = 0;
      entry = null;
      for (int i = 0; i < ENTRIES; i++) begin
        if (entries[i] != null && entries[i].req == fill) entry = entries[i];
      end
      if (entry == null) fail("victim timing: no entry for the fill");

      rq_pct  = 100;
      fb_pct  = 100;
      gap_pct = 0;
      hb_hold = 1;

      // the lookup is taken about two cycles after it is queued
      if (d < 0 && entry != null) begin
        entry.held = 0;
        entry.due  = cycle;
        wait_cycles(-d);
      end
      send(job, 0, rows[0], 0, 0);
      lookup = last_request();
      if (d >= 0 && entry != null) begin
        entry.held = 0;
        entry.due  = cycle + d;
      end
      wait_cycles(40);
      hb_hold = 0;
      wait_quiet();
      set_defaults();
      if (lookup.state == REQ_HIT) hit_offsets++;
      else miss_offsets++;
      if (verbose)
        $display("victim timing %0d: lookup taken %0d, first beat sent %0d, %s", d,
                 lookup.accept_cycle, entry.first_cycle, (lookup.state == REQ_HIT) ? "hit" : "miss");
    end
    $display("victim timing: lookup hit at %0d offsets, missed at %0d", hit_offsets, miss_offsets);
    if (hit_offsets == 0 || miss_offsets == 0) fail("victim timing did not cover both outcomes");
  endtask

  // FIRST BEATS BACK TO BACK
  // Two rows of one empty set get their first beats in consecutive cycles, so the second victim
  // choice must see the way the first one took a cycle earlier.
  task automatic directed_back_to_back();
    job_c      job;
    bit [31:0] rows[$];
    request_c  first;
    request_c  second;
    entry_c    entry_first;
    entry_c    entry_second;
    $display("%0d: first beats back to back", cycle);
    job = new_job(1);
    job.tables[0] = new_table(2, 4'hF);
    load_job(job, 0);
    for (int round = 0; round < 8; round++) begin
      rows_in_set(0, line_of(job), 40 + round, 2, rows);
      hold_new_entries = 1;
      send(job, 0, rows[0], 0, 1);
      first = last_request();
      send(job, 0, rows[1], 0, 1);
      second = last_request();
      expected_misses += 2;
      wait_state(second, REQ_MISS);
      wait_state(first, REQ_MISS);
      hold_new_entries = 0;
      entry_first  = null;
      entry_second = null;
      for (int i = 0; i < ENTRIES; i++) begin
        if (entries[i] != null && entries[i].req == first) entry_first = entries[i];
        if (entries[i] != null && entries[i].req == second) entry_second = entries[i];
      end
      if (entry_first == null || entry_second == null) fail("back to back: entries missing");
      fb_pct  = 100;
      gap_pct = 100;
      if (entry_first != null && entry_second != null) begin
        entry_first.held  = 0;
        entry_first.due   = cycle;
        entry_second.held = 0;
        entry_second.due  = cycle + 1;
      end
      wait_quiet();
      set_defaults();
      send_rows(job, 0, rows, 1, 0);
    end
  endtask

  // COMMIT AGAINST A BUSY WAY
  // Hits keep reading the only way while a new row fills it, so the row's last beats wait in
  // the write buffer. Lookups of the new row follow right behind its fill.
  task automatic directed_busy_way();
    job_c      job;
    bit [31:0] hot[$];
    bit [31:0] fresh[$];
    request_c  request;
    int        fresh_hits;
    $display("%0d: commit against a busy way", cycle);
    job = new_job(1);
    job.tables[0] = new_table(8, 4'h1);
    load_job(job, 0);
    rows_apart(0, line_of(job), 12, hot);
    fresh = hot[4:11];
    hot = hot[0:3];
    send_rows(job, 0, hot, 0, 1);
    fresh_hits = 0;
    foreach (fresh[f]) begin
      int hits_before = hits;
      rq_pct       = 100;
      hb_ready_pct = 100;
      fb_pct       = 100;
      lat_min      = 2;
      lat_max      = 4;
      gap_pct      = 0;
      burst_pct    = 100;
      for (int i = 0; i < 6; i++) send(job, 0, hot[i%4]);
      send(job, 0, fresh[f]);
      request = last_request();
      for (int i = 0; i < 40; i++) begin
        send(job, 0, hot[i%4]);
        if (i % 4 == 3) send(job, 0, fresh[f]);
        while (send_q.size() > 2) @(posedge clk);
      end
      wait_quiet();
      set_defaults();
      if (verbose) $display("busy way row %0d: %0d hits", fresh[f], hits - hits_before);
    end
    foreach (fresh[f]) begin
      if (filled.exists(fill_key(job.era, 0, fresh[f]))) fresh_hits++;
    end
    $display("busy way: %0d of %0d fresh rows filled", fresh_hits, fresh.size());
  endtask

  // FILLS CUT OFF
  // Row Y is resident in the only way. X of the same set chooses Y's way as victim and its fill
  // is cut off, so both Y and X must miss afterwards.
  task automatic directed_cut(int kind);
    job_c      job;
    bit [31:0] rows[$];
    bit [31:0] single[$];
    request_c  request;
    int        line;
    int        beats_before;
    job = new_job(1);
    job.tables[0] = new_table(4, 4'h1);
    load_job(job, 0);
    line = line_of(job);
    rows_in_set(0, line, 30 + kind, 2, rows);
    single = rows[0:0];
    send_rows(job, 0, single, 0, 1);
    single = rows[0:0];
    send_rows(job, 0, single, 1, 0);
    if (kind == 0) next_error_at = 2;
    if (kind == 1) next_expire_at = 2;
    if (kind == 2) begin
      beats_before = fb_beats;
      send(job, 0, rows[1], 0, 1);
      expected_misses++;
      while (fb_beats < beats_before + 2) @(posedge clk);
      do_abort();
      job = job_like(job);
      load_job(job, 1);
    end else begin
      single = rows[1:1];
      send_rows(job, 0, single, 0, 1);
    end
    single = rows[0:0];
    send_rows(job, 0, single, 0, 1);
    single = rows[1:1];
    send_rows(job, 0, single, 0, 1);
  endtask

  // KEEP CACHE
  // Rows whose sets differ for every table at line lengths 4 and 8, so no fill evicts another.
  task automatic rows_apart_all(int tables, int count, ref bit [31:0] found[$]);
    bit        used[string];
    bit        clash;
    bit [31:0] row = 11;
    found.delete();
    while (found.size() < count) begin
      clash = 0;
      for (int t = 0; t < tables; t++) begin
        if (used.exists($sformatf("4/%0d", set_of(t, row, 4))) ||
            used.exists($sformatf("8/%0d", set_of(t, row, 8))))
          clash = 1;
      end
      if (!clash) begin
        for (int t = 0; t < tables; t++) begin
          used[$sformatf("4/%0d", set_of(t, row, 4))] = 1;
          used[$sformatf("8/%0d", set_of(t, row, 8))] = 1;
        end
        found.push_back(row);
      end
      row += 5;
    end
  endtask

  task automatic fill_and_hit(job_c job, bit [31:0] rows[$], int tables, bit hit);
    for (int t = 0; t < tables; t++) begin
      if (job.tables[t].enabled()) send_rows(job, t, rows, hit, !hit);
    end
  endtask

  task automatic directed_keep();
    job_c      job;
    job_c      next;
    job_c      other;
    job_c      empty;
    bit [31:0] rows[$];
    $display("%0d: keep", cycle);
    job = new_job(4);
    job.tables[0] = new_table(1, 4'hF);
    job.tables[1] = new_table(4, 4'hF);
    job.tables[2] = new_table(2, 4'h3);
    job.tables[3] = new_table(2, 4'h0);
    load_job(job, 0);
    rows_apart_all(4, 8, rows);
    fill_and_hit(job, rows, 4, 0);

    // same tables, kept
    next = job_like(job);
    load_job(next, 1);
    fill_and_hit(next, rows, 4, 1);

    // the next job's early compare gives way to this job's first lookup
    next = job_like(job);
    load_job(next, 1);
    wait_cycles(100);
    other = job_like(job);
    load_job(other, 1);
    fill_and_hit(next, rows, 4, 1);
    fill_and_hit(other, rows, 4, 1);

    // a job without lookups between two kept jobs leaves the resident set alone
    empty = new_job(2);
    empty.tables[0] = new_table(2, 4'h0);
    empty.tables[1] = new_table(8, 4'h0);
    load_job(empty, 0);
    send_rows(empty, 0, rows, 0, 1);
    next = job_like(job);
    load_job(next, 1);
    fill_and_hit(next, rows, 4, 1);

    // a kept job that enables fewer tables
    next = job_like(job);
    next.tables[2].mask = 4'h0;
    load_job(next, 1);
    fill_and_hit(next, rows, 4, 1);

    // an invalid table with a mask and an R that would change L takes no part
    next = job_like(job);
    next.tables[3].valid = 0;
    next.tables[3].mask  = 4'h8;
    next.tables[3].beats = 8;
    load_job(next, 1);
    if (!keep_allowed(next)) fail("the model refuses keep over an invalid table");
    fill_and_hit(next, rows, 4, 1);

    // made valid it is not in the resident set, so keep is refused
    next = job_like(next);
    next.tables[3].valid = 1;
    next.tables[3].beats = 2;
    load_job(next, 1);
    if (keep_allowed(next)) fail("the model keeps the cache for a table that was invalid");
    fill_and_hit(next, rows, 4, 0);
    fill_and_hit(next, rows, 4, 1);

    // keep flag clear
    next = job_like(job);
    load_job(next, 0);
    fill_and_hit(next, rows, 4, 0);
    fill_and_hit(next, rows, 4, 1);
    job = next;

    // one field changed at a time
    for (int change = 0; change < 7; change++) begin
      next = job_like(job);
      case (change)
        0: next.tables[0].base = next.tables[0].base + 64'h1000;
        1: next.tables[1].rows = next.tables[1].rows + 1;
        2: next.tables[2].beats = 3;
        3: next.tables[0].hashed = !next.tables[0].hashed;
        4: next.tables[1].seed = next.tables[1].seed ^ 64'h1;
        5: next.tables[2].mask = 4'h6;
        default: begin
          // line length 8 from a table that had no lookups
          next.tables[3].beats = 8;
          next.tables[3].mask  = 4'h8;
        end
      endcase
      load_job(next, 1);
      if (keep_allowed(next)) fail($sformatf("keep change %0d not seen by the model", change));
      fill_and_hit(next, rows, 4, 0);
      fill_and_hit(next, rows, 4, 1);
      job = next;
    end

    // reset, then keep asked for the same tables
    $display("%0d: keep across reset", cycle);
    do_reset();
    next = job_like(job);
    load_job(next, 1);
    fill_and_hit(next, rows, 4, 0);
    fill_and_hit(next, rows, 4, 1);
    job = next;

    // abort, then keep asked for the same tables
    $display("%0d: keep after an abort", cycle);
    do_abort();
    next = job_like(job);
    load_job(next, 1);
    fill_and_hit(next, rows, 4, 0);
    fill_and_hit(next, rows, 4, 1);
  endtask

  // KEEP CACHE WITH TWO PORTS
  // Placement and the port-1 offset join the keep decision. Pairs of jobs are loaded before
  // either looks up, so both are in flight and the second one's early compare runs against a
  // resident set that the first may still replace.
  task automatic keep_expect(job_c job, bit kept);
    if (keep_allowed(job) != kept)
      fail($sformatf("the model %s job %0d", kept ? "refuses" : "keeps", job.number));
  endtask

  task automatic directed_keep_ports();
    job_c      job;
    job_c      first;
    job_c      second;
    bit [31:0] rows[$];
    $display("%0d: keep with two ports", cycle);
    job = new_job(5);
    job.tables[0] = new_table(2, 4'hF);
    job.tables[1] = new_table(4, 4'h3);
    job.tables[2] = new_table(2, 4'hC);
    job.tables[3] = new_table(8, 4'h0);
    job.tables[4] = new_table(8, 4'hF);
    job.tables[0].place = `VD_PLACE_STRIPED;
    job.tables[1].place = `VD_PLACE_PORT1;
    job.tables[3].place = `VD_PLACE_PORT1;
    job.tables[4].place = `VD_PLACE_BAD;
    job.tables[4].valid = 0;
    job.row1 = 32'hFFFF_FFF0;
    load_job(job, 0);
    rows_apart_all(5, 8, rows);
    fill_and_hit(job, rows, 5, 0);

    // same placement and offset, kept
    first = job_like(job);
    load_job(first, 1);
    keep_expect(first, 1);
    fill_and_hit(first, rows, 5, 1);

    // a kept job and one whose offset differs, both in flight
    first  = job_like(job);
    second = job_like(job);
    second.row1 = job.row1 + 1;
    load_job(first, 1);
    load_job(second, 1);
    keep_expect(first, 1);
    fill_and_hit(first, rows, 5, 1);
    keep_expect(second, 0);
    fill_and_hit(second, rows, 5, 0);
    fill_and_hit(second, rows, 5, 1);
    job = second;

    // A placement change replaces the resident set while the next job's early answer, taken
    // against the old one, waits. That answer must be dropped.
    first = job_like(job);
    first.tables[1].place = `VD_PLACE_STRIPED;
    second = job_like(job);
    load_job(first, 1);
    load_job(second, 1);
    wait_cycles(100);
    keep_expect(first, 0);
    fill_and_hit(first, rows, 5, 0);
    fill_and_hit(first, rows, 5, 1);
    keep_expect(second, 0);
    fill_and_hit(second, rows, 5, 0);
    fill_and_hit(second, rows, 5, 1);
    job = second;

    // each placement change of an enabled table refuses
    for (int change = 0; change < 3; change++) begin
      first = job_like(job);
      case (change)
        0: first.tables[0].place = `VD_PLACE_PORT1;
        1: first.tables[1].place = `VD_PLACE_PORT0;
        default: first.tables[2].place = `VD_PLACE_STRIPED;
      endcase
      load_job(first, 1);
      keep_expect(first, 0);
      fill_and_hit(first, rows, 5, 0);
      fill_and_hit(first, rows, 5, 1);
      job = first;
    end

    // Without an enabled table on port 1 the offset takes no part, even with a port-1 table of
    // mask 0 and a bad placement on an invalid table.
    first = job_like(job);
    for (int t = 0; t < 3; t++) first.tables[t].place = `VD_PLACE_PORT0;
    load_job(first, 1);
    keep_expect(first, 0);
    fill_and_hit(first, rows, 5, 0);
    job = first;
    first = job_like(job);
    first.row1 = ~job.row1;
    second = job_like(job);
    second.row1 = 32'd0;
    load_job(first, 1);
    load_job(second, 1);
    keep_expect(first, 1);
    fill_and_hit(first, rows, 5, 1);
    keep_expect(second, 1);
    fill_and_hit(second, rows, 5, 1);

    // Back on port 1 the offset counts again, and the resident set still holds the offset of
    // the job that made it, not that of the jobs kept since.
    first = job_like(job);
    first.tables[1].place = `VD_PLACE_PORT1;
    load_job(first, 1);
    keep_expect(first, 0);
    fill_and_hit(first, rows, 5, 0);
    job = first;
    first = job_like(job);
    first.tables[0].mask = 4'h0;
    second = job_like(job);
    second.row1 = job.row1 ^ 32'h8000_0000;
    load_job(first, 1);
    load_job(second, 1);
    keep_expect(first, 1);
    fill_and_hit(first, rows, 5, 1);
    keep_expect(second, 0);
    fill_and_hit(second, rows, 5, 0);
    fill_and_hit(second, rows, 5, 1);
  endtask

  // OFFSET OF A ONE-TABLE JOB
  // Three one-table jobs with offset A fill every copy, and the last two keep the resident set.
  // The next job has offset B, and its table write and job start come in consecutive cycles,
  // so its early compare can run in the second cycle after the write. It must not start a walk,
  // because the offset of its copy already differs from the resident set's.
  task automatic directed_keep_one_table();
    job_c      job;
    job_c      next;
    bit [31:0] rows[$];
    int        walks;
    bit        watch;
    $display("%0d: keep with one-table jobs", cycle);
    job = new_job(1);
    job.tables[0] = new_table(4, 4'hF);
    job.tables[0].place = `VD_PLACE_PORT1;
    job.row1 = 32'h0000_0A00;
    load_job(job, 0);
    rows_apart_all(1, 4, rows);
    fill_and_hit(job, rows, 1, 0);
    for (int round = 0; round < 2; round++) begin
      next = job_like(job);
      load_job(next, 1);
      keep_expect(next, 1);
      fill_and_hit(next, rows, 1, 1);
    end
    wait_quiet();

    next = job_like(job);
    next.row1 = 32'h0000_0B00;
    walks = 0;
    watch = 1;
    bc_pct = 100;
    fork
      while (watch) begin
        @(posedge clk);
        if (u_dut.u_keep.idle_early && (u_dut.u_keep.early_bank == next.bank)) walks++;
      end
      begin
        load_job(next, 1);
        wait_cycles(8);
        watch = 0;
      end
    join
    bc_pct = 80;
    checks++;
    if (walks != 0)
      fail($sformatf("job %0d started %0d early walks with an offset that differs", next.number,
                     walks));
    keep_expect(next, 0);
    fill_and_hit(next, rows, 1, 0);
    fill_and_hit(next, rows, 1, 1);
  endtask

  // ONE ROW, ONE WAY
  // Row A misses twice with reads of their own, as when its first read is closed for merging.
  // The second read's first beat comes while the first fill is in flight (case 0), after it
  // committed (case 1), or d cycles after the first fill's first beat (case 2). A must end up
  // in exactly one line of its otherwise empty set.
  function automatic entry_c entry_of(request_c request);
    for (int i = 0; i < ENTRIES; i++) begin
      if (entries[i] != null && entries[i].req == request) return entries[i];
    end
    return null;
  endfunction

  function automatic int set_lines(int set);
    int total = 0;
    for (int way = 0; way < 4; way++) total += u_dut.line_valid_reg[way][set];
    return total;
  endfunction

  task automatic release_entry(entry_c entry, int delay);
    entry.held = 0;
    entry.due  = cycle + delay;
  endtask

  task automatic directed_one_way();
    job_c      job;
    bit [31:0] rows[$];
    bit [31:0] single[$];
    request_c  first;
    request_c  second;
    entry_c    entry_first;
    entry_c    entry_second;
    int        set;
    int        line;
    int        round;
    $display("%0d: one row, one way", cycle);
    job = new_job(1);
    job.tables[0] = new_table(4, 4'hF);
    load_job(job, 0);
    line  = line_of(job);
    round = 0;
    for (int kind = 0; kind < 3; kind++) begin
      for (int d = 0; d < ((kind == 2) ? 7 : 2); d++) begin
        set = (3 + 5 * round) % (WAY_BEATS / line);
        round++;
        rows_in_set(0, line, set, 1, rows);
        merge_pct        = 0;
        hold_new_entries = 1;
        send(job, 0, rows[0], 0, 1);
        first = last_request();
        expected_misses++;
        wait_state(first, REQ_MISS);
        entry_first = entry_of(first);
        if (entry_first == null) begin
          fail("one way: no read for the first miss");
          continue;
        end
        fb_pct  = 100;
        gap_pct = 0;
        if (kind == 0) begin
          // the first fill stops after its first beat, so its entry is closed
          entry_first.hold_at = 1;
          release_entry(entry_first, 0);
          while (entry_first.next_beat == 0) @(posedge clk);
          wait_cycles(6);
        end
        send(job, 0, rows[0], 0, 1);
        second = last_request();
        expected_misses++;
        wait_state(second, REQ_MISS);
        entry_second = entry_of(second);
        if (entry_second == null) begin
          fail("one way: no read for the second miss");
          continue;
        end
        hold_new_entries = 0;
        case (kind)
          0: begin
            release_entry(entry_second, 0);
            while (entry_second.next_beat == 0) @(posedge clk);
            wait_cycles(6);
            entry_first.hold_at = -1;
            entry_first.due = cycle + d;
          end
          1: begin
            release_entry(entry_first, 0);
            while (entries[entry_first.index] == entry_first) @(posedge clk);
            wait_cycles(12 + d);
            release_entry(entry_second, 0);
          end
          default: begin
            release_entry(entry_first, 0);
            release_entry(entry_second, d);
          end
        endcase
        wait_quiet();
        set_defaults();
        checks++;
        if (set_lines(set) != 1)
          fail($sformatf("one way, case %0d, offset %0d: %0d lines valid in set %0d", kind, d,
                         set_lines(set), set));
        single = rows[0:0];
        send_rows(job, 0, single, 1, 0);
      end
    end
  endtask

  // HEADERS
  // Hit rows of several lengths follow each other with the pool always ready and then with the
  // pool taking a beat every other cycle, as it does for INT4 beats.
  task automatic directed_headers();
    job_c      job;
    bit [31:0] rows  [3][$];
    bit [31:0] found [$];
    $display("%0d: headers on hit beats", cycle);
    job = new_job(3);
    job.tables[0] = new_table(8, 4'hF);
    job.tables[1] = new_table(1, 4'hF);
    job.tables[2] = new_table(3, 4'hF);
    load_job(job, 0);

    // each table's rows take distinct sets, so no set needs more than three ways
    for (int t = 0; t < 3; t++) begin
      rows_apart(t, line_of(job), 10, found);
      rows[t] = found;
      send_rows(job, t, rows[t], 0, 1);
    end
    for (int pass = 0; pass < 2; pass++) begin
      rq_pct       = 100;
      hb_ready_pct = 100;
      int4_passes  = (pass == 1);
      for (int i = 0; i < 10; i++) begin
        for (int t = 0; t < 3; t++) begin
          send(job, t, rows[t][i], 1, 0);
          expected_hits++;
        end
      end
      wait_quiet();
    end
    set_defaults();
  endtask

  task automatic run_directed();
    directed_headers();
    directed_masks();
    directed_pinned();
    directed_victim_timing();
    directed_back_to_back();
    directed_busy_way();
    directed_one_way();
    $display("%0d: fill cut by an error beat", cycle);
    directed_cut(0);
    $display("%0d: fill cut by an expiry", cycle);
    directed_cut(1);
    $display("%0d: fill cut by an abort", cycle);
    directed_cut(2);
    directed_keep();
    directed_keep_ports();
    directed_keep_one_table();
  endtask

  // LINE LENGTHS
  // Twice as many distinct rows as lines are filled, then the valid lines are counted.
  task automatic run_lines();
    job_c   job;
    int     sets;
    int     lines;
    int     used;
    int     capacity;
    int     first_hits;
    int     top_set;
    bit     set_used[int];
    for (int line = 1; line <= 8; line++) begin
      job = new_job(2);
      job.tables[0] = new_table(line, 4'hF);
      job.tables[1] = new_table((line > 1) ? line - 1 : 1, 4'hF);
      load_job(job, 0);
      sets     = WAY_BEATS / line;
      capacity = 4 * sets;
      rq_pct   = 100;
      fb_pct   = 100;
      lat_min  = 2;
      lat_max  = 8;
      gap_pct  = 0;

      // beats of one read back to back unless +burst= says otherwise
      if (!$value$plusargs("burst=%d", burst_pct)) burst_pct = 100;
      // every miss gets a read of its own, so every row is filled
      for (int i = 0; i < 2 * capacity; i++) begin
        send(job, i % 2, 32'(i * 7 + 1));
        while (send_q.size() > 4 || free_entries.size() < 16) @(posedge clk);
      end
      wait_quiet();
      lines = valid_lines();
      set_used.delete();
      for (int i = 0; i < 2 * capacity; i++) begin
        set_used[set_of(i % 2, 32'(i * 7 + 1), line)] = 1;
      end
      used = set_used.size();
      top_set = 0;
      foreach (set_used[s]) if (s > top_set) top_set = s;
      first_hits = hits;
      for (int i = 0; i < 2 * capacity; i += 3) begin
        send(job, i % 2, 32'(i * 7 + 1));
        if (send_q.size() > 16) wait_cycles(8);
      end
      wait_quiet();
      $display("line %0d: sets %0d, words used %0d of %0d, sets addressed %0d, lines valid %0d of %0d (%0d%%), hits on a third of the rows %0d",
               line, sets, sets * line, WAY_BEATS, used, lines, capacity, 100 * lines / capacity,
               hits - first_hits);
      checks++;
      if (top_set != sets - 1 || used * 100 < sets * 99)
        fail($sformatf("line %0d: %0d of %0d sets addressed, highest %0d", line, used, sets, top_set));
      if (lines * 4 < capacity * 3)
        fail($sformatf("line %0d: only %0d of %0d lines valid", line, lines, capacity));
      set_defaults();
    end
  endtask

  // RANDOM
  // Few offsets, so that similar jobs often keep the same one.
  function automatic bit [`VD_ROW1_W-1:0] draw_row1();
    case ($urandom_range(2, 0))
      0: return '0;
      1: return '1;
      default: return 32'h0000_1000;
    endcase
  endfunction

  task automatic random_job(ref job_c job, input bit similar);
    int count;
    if (similar && job != null) begin
      job = job_like(job);
      if ($urandom_range(3, 0) == 0) begin
        case ($urandom_range(5, 0))
          0: job.tables[0].seed = job.tables[0].seed + 1;
          1: job.tables[0].mask = 4'($urandom_range(15, 1));
          2: job.tables[job.count-1].beats = 4'($urandom_range(8, 1));
          3: job.tables[0].place = 2'($urandom_range(2, 0));
          4: job.row1 = draw_row1();
          default: job.tables[0].base = job.tables[0].base + 64'h40_0000;
        endcase
      end
      return;
    end
    count = $urandom_range(6, 1);
    job = new_job(count);
    job.row1 = draw_row1();
    for (int t = 0; t < count; t++) begin : g_table
      bit [3:0] mask;
      case ($urandom_range(5, 0))
        0: mask = 4'h0;
        1: mask = 4'(1 << $urandom_range(3, 0));
        2: mask = 4'(3 << (2 * $urandom_range(1, 0)));
        default: mask = 4'hF;
      endcase
      job.tables[t] = new_table($urandom_range(8, 1), mask);
      job.tables[t].place = 2'($urandom_range(2, 0));
      if (t > 0 && $urandom_range(19, 0) == 0) begin
        job.tables[t].valid = 0;
        job.tables[t].place = 2'($urandom);
      end
    end
  endtask

  task automatic run_random(int scale);
    job_c      job;
    bit [31:0] hot[$];
    bit [31:0] colliding[$];
    int        table_id;
    int        requests;
    job = null;
    for (int round = 0; round < 40 * scale; round++) begin
      random_job(job, $urandom_range(1, 0));

      // a new job object, even a similar one, keeps the bank alternation of the command unit
      load_job(job, $urandom_range(2, 0) != 0);
      rq_pct       = $urandom_range(100, 30);
      mq_ready_pct = $urandom_range(100, 30);
      hb_ready_pct = $urandom_range(100, 20);
      int4_passes  = (round % 4 == 3);
      fb_pct       = $urandom_range(100, 40);
      lat_max      = $urandom_range(60, 6);
      lat_min      = $urandom_range(lat_max, 2);
      err_pct      = $urandom_range(60, 0);
      expire_pct   = $urandom_range(40, 0);
      gap_pct      = $urandom_range(50, 0);
      burst_pct    = $urandom_range(100, 0);
      hot.delete();
      for (int i = 0; i < 24; i++) hot.push_back(32'($urandom_range(200, 0)));
      rows_in_set(0, line_of(job), (line_of(job) == 0) ? 0 : $urandom_range(3, 0), 10, colliding);
      requests = $urandom_range(400, 50);
      for (int i = 0; i < requests; i++) begin
        table_id = $urandom_range(job.count - 1, 0);
        while (!job.tables[table_id].valid) table_id = (table_id + 1) % job.count;
        if (table_id == 0 && $urandom_range(1, 0) == 0) send(job, 0, colliding[$urandom_range(9, 0)]);
        else send(job, table_id, hot[$urandom_range(23, 0)]);
        if ($urandom_range(199, 0) == 0) hb_hold = !hb_hold;
        if (send_q.size() > 8) wait_cycles($urandom_range(8, 1));
      end
      hb_hold = 0;
      case ($urandom_range(19, 0))
        0: begin
          wait_cycles($urandom_range(80, 0));
          do_abort();
          job = null;
        end
        1: begin
          if (round % 10 == 9) begin
            do_reset();
            job = null;
          end
        end
        default: ;
      endcase
    end
    set_defaults();
  endtask
