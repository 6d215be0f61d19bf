// Checkers for the hot-row cache, its fill unit and its hit queue.
module vd_cache_sva #(
    parameter int HIT_DEPTH  = 8,
    parameter int MISS_DEPTH = 4,
    parameter int WORD_W     = 10,
    parameter int MISS_W     = 194,
    parameter int WAY_WORDS  = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic idle,

    input logic              rq_valid,
    input logic              rq_ready,
    input logic              mq_valid,
    input logic              mq_ready,
    input logic [MISS_W-1:0] mq_payload,
    input logic              hb_valid,
    input logic              hb_ready,
    input logic [     534:0] hb_payload,
    input logic [       2:0] hb_beat,
    input logic [      31:0] hb_low,      // low word of the beat's data
    input logic [       1:0] hb_fmt,
    input logic [       4:0] hb_frac,
    input logic [      31:0] hb_qhdr,
    input logic [       8:0] hb_cause,

    input logic                 s0_valid_reg,
    input logic                 s0_advance,
    input logic                 s1_valid_reg,
    input logic                 s2_valid_reg,
    input logic                 s2_hit,
    input logic                 s2_miss,
    input logic                 s2_lookup,
    input logic                 s2_race,
    input logic [          3:0] s2_mask_reg,
    input logic [          1:0] s2_way,
    input logic [          3:0] hit_count,
    input logic [          2:0] miss_count,
    input logic                 tag_read,
    input logic                 tag_write,
    input logic                 keep_flush,
    input logic                 evict_valid,
    input logic [   WORD_W-1:0] evict_set,
    input logic [          1:0] evict_way,
    input logic [         37:0] evict_key,
    input logic                 commit_fire,
    input logic [   WORD_W-1:0] commit_set,
    input logic [          1:0] commit_way,
    input logic [WAY_WORDS-1:0] line_valid     [        4],
    input logic [        255:0] fill_busy,
    input logic [   WORD_W-1:0] fill_set       [      256],
    input logic [          1:0] fill_way       [      256],
    input logic                 epoch,
    input logic [HIT_DEPTH-1:0] hit_valid,
    input logic [HIT_DEPTH-1:0] hit_epoch,
    input logic [   WORD_W-1:0] hit_set        [HIT_DEPTH],
    input logic [          1:0] hit_way        [HIT_DEPTH],
    input logic                 mq_fill,
    input logic [          3:0] mq_mask,
    input logic                 evt_cache_hit,
    input logic                 evt_cache_miss,
    input logic                 evt_cache_fill,
    input logic                 evt_cache_evict,
    input logic                 evt_cache_flush
);

  // rst_n at the last edge, low until the first reset. A disable condition reads rst_n after the
  // edge, so a reset of one edge needs this to cover the checks that span it, and a unit's reset
  // copy is unknown until the pin reaches it.
  logic reset_seen;
  logic rst_q;
  initial begin
    reset_seen = 1'b0;
    rst_q = 1'b0;
  end
  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
    rst_q <= rst_n === 1'b1 && reset_seen;
  end

  default clocking cb @(posedge clk);
  endclocking

  int failures = 0;

  function automatic void report(string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  // LOOKUP COUNT
  // Every accepted request is in a stage or has left as exactly one hit or one miss.
  int accepted;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      accepted <= 0;
    end else begin
      accepted <= accepted + int'(rq_valid && rq_ready) - int'(s2_valid_reg);
    end
  end

  a_in_flight :
  assert property (disable iff (!rst_n || !rst_q || abort) accepted == int'(s0_valid_reg) +
                   int'(s1_valid_reg) + int'(s2_valid_reg))
  else report("a_in_flight");

  a_one_outcome :
  assert property (disable iff (!rst_n || !rst_q) s2_valid_reg |-> (s2_hit ^ s2_miss))
  else report("a_one_outcome");

  a_bypass_misses :
  assert property (disable iff (!rst_n || !rst_q) s2_valid_reg && !s2_lookup |-> s2_miss)
  else report("a_bypass_misses");

  a_hit_in_mask :
  assert property (disable iff (!rst_n || !rst_q) s2_hit |-> s2_mask_reg[s2_way])
  else report("a_hit_in_mask");

  a_race_misses :
  assert property (disable iff (!rst_n || !rst_q) s2_valid_reg && s2_race |-> !s2_hit)
  else report("a_race_misses");

  // ROOM AFTER THE TAG READ
  a_hit_room :
  assert property (disable iff (!rst_n || !rst_q) s2_hit |-> int'(hit_count) < HIT_DEPTH)
  else report("a_hit_room");

  a_miss_room :
  assert property (disable iff (!rst_n || !rst_q) s2_miss |-> int'(miss_count) < MISS_DEPTH)
  else report("a_miss_room");

  a_fill_flag :
  assert property (disable iff (!rst_n || !rst_q) mq_valid |-> !mq_fill || mq_mask != 4'd0)
  else report("a_fill_flag");

  // TAG PORT AND INVALIDATION
  a_tag_port :
  assert property (disable iff (!rst_n || !rst_q) tag_write |-> !tag_read)
  else report("a_tag_port");

  a_flush_holds_input :
  assert property (disable iff (!rst_n || !rst_q) keep_flush |-> !s0_advance)
  else report("a_flush_holds_input");

  // Every way's tag request copy writes the allocation of the cycle before, and reads the set
  // of a lookup that advances.
  for (genvar w = 0; w < 4; w++) begin : g_tag_copy
    a_tag_write_copy :
    assert property (disable iff (!rst_n || !rst_q)
        vd_cache.tag_we_reg[w] == (tag_write && vd_cache.u_fill.hist_way_reg[0] == w) &&
        (vd_cache.tag_we_reg[w] -> vd_cache.tag_en_reg[w] &&
         vd_cache.tag_addr_reg[w] == vd_cache.u_fill.hist_set_reg[0]))
    else report("a_tag_write_copy");

    a_tag_read_copy :
    assert property (disable iff (!rst_n || !rst_q) tag_read |-> vd_cache.tag_en_reg[w] &&
                     !vd_cache.tag_we_reg[w] && vd_cache.tag_addr_reg[w] == vd_cache.s0_set)
    else report("a_tag_read_copy");
  end

  // VICTIM
  // A waiting hit pins its set and way, or its whole way when it is of an older epoch.
  logic victim_pinned;

  always_comb begin
    victim_pinned = 1'b0;
    for (int i = 0; i < HIT_DEPTH; i++) begin
      if (hit_valid[i] && hit_way[i] == evict_way && (hit_set[i] == evict_set || hit_epoch[i] != epoch))
        victim_pinned = 1'b1;
    end
  end

  a_victim_unpinned :
  assert property (disable iff (!rst_n || !rst_q) evict_valid |-> !victim_pinned)
  else report("a_victim_unpinned");

  // ONE ROW, ONE WAY
  // The key of every line as its victim choice gave it. A line holds its key while it is valid
  // or being filled, so no victim may be chosen for a key that some way of the set holds, and
  // a commit never makes a second valid line of one key.
  logic [37:0] line_key    [4][WAY_WORDS];
  logic [ 3:0] set_filling;
  logic        key_held;
  logic        key_twice;

  always @(posedge clk) begin
    if (evict_valid) line_key[evict_way][evict_set] <= evict_key;
  end

  always_comb begin
    set_filling = 4'd0;
    key_held = 1'b0;
    key_twice = 1'b0;
    if (evict_valid) begin
      for (int e = 0; e < 256; e++) begin
        if (fill_busy[e] && fill_set[e] == evict_set) set_filling[fill_way[e]] = 1'b1;
      end
      for (int w = 0; w < 4; w++) begin
        if ((line_valid[w][evict_set] || set_filling[w]) && line_key[w][evict_set] == evict_key)
          key_held = 1'b1;
      end
    end
    if (commit_fire) begin
      for (int w = 0; w < 4; w++) begin
        if (w != int'(commit_way) && line_valid[w][commit_set] &&
            line_key[w][commit_set] == line_key[commit_way][commit_set])
          key_twice = 1'b1;
      end
    end
  end

  a_one_way_victim :
  assert property (disable iff (!rst_n || !rst_q || abort) evict_valid |-> !key_held)
  else report("a_one_way_victim");

  a_one_way_valid :
  assert property (disable iff (!rst_n || !rst_q || abort) commit_fire && !keep_flush |-> !key_twice)
  else report("a_one_way_valid");

  // HANDSHAKES DRIVEN
  a_no_x :
  assert property (disable iff (!rst_n || !rst_q) !$isunknown(
      {
        rq_ready,
        mq_valid,
        hb_valid,
        idle,
        evt_cache_hit,
        evt_cache_miss,
        evt_cache_fill,
        evt_cache_evict,
        evt_cache_flush
      }
  ))
  else report("a_no_x");

  a_mq_known :
  assert property (disable iff (!rst_n || !rst_q) mq_valid |-> !$isunknown(mq_payload))
  else report("a_mq_known");

  a_hb_known :
  assert property (disable iff (!rst_n || !rst_q) hb_valid |-> !$isunknown(
      {hb_payload, hb_fmt, hb_frac, hb_qhdr}
  ))
  else report("a_hb_known");

  // An abort flushes both outputs, the one legal way for a record to disappear.
  a_mq_held :
  assert property (disable iff (!rst_n || !rst_q) mq_valid && !mq_ready && !abort |=> mq_valid)
  else report("a_mq_held");

  a_mq_stable :
  assert property (disable iff (!rst_n || !rst_q) mq_valid && !mq_ready && !abort |=> $stable(
      mq_payload
  ))
  else report("a_mq_stable");

  a_hb_held :
  assert property (disable iff (!rst_n || !rst_q) hb_valid && !hb_ready && !abort |=> hb_valid)
  else report("a_hb_held");

  a_hb_stable :
  assert property (disable iff (!rst_n || !rst_q) hb_valid && !hb_ready && !abort |=> $stable(
      hb_payload
  ))
  else report("a_hb_stable");

  a_hb_format_stable :
  assert property (disable iff (!rst_n || !rst_q) hb_valid && !hb_ready && !abort |=> $stable(
      {hb_fmt, hb_frac, hb_qhdr}
  ))
  else report("a_hb_format_stable");

  // HIT HEADERS
  // A hit's beats leave in order from beat 0, so each beat must carry the low word of the first
  // beat handed on before it. An abort empties the output, and the next hit starts at beat 0.
  logic [31:0] hit_header;
  wire         hb_fire = hb_valid && hb_ready;

  always_ff @(posedge clk) begin
    if (hb_fire && hb_beat == 3'd0) hit_header <= hb_low;
  end

  a_hb_header_first :
  assert property (disable iff (!rst_n || !rst_q) hb_valid && hb_beat == 3'd0 |-> hb_qhdr == hb_low)
  else report("a_hb_header_first");

  a_hb_header_later :
  assert property (disable iff (!rst_n || !rst_q) hb_valid && hb_beat != 3'd0 |-> hb_qhdr == hit_header)
  else report("a_hb_header_later");

  a_hb_cause :
  assert property (disable iff (!rst_n || !rst_q) hb_valid |-> hb_cause == '0)
  else report("a_hb_cause");

  // ABORT AND IDLE
  a_abort_drops :
  assert property (disable iff (!rst_n || !rst_q) abort |=> !s0_valid_reg && !s1_valid_reg &&
                   !s2_valid_reg && !mq_valid && !hb_valid && hit_count == 0)
  else report("a_abort_drops");

  a_idle_quiet :
  assert property (disable iff (!rst_n || !rst_q) idle |-> !mq_valid && !hb_valid && hit_count == 0)
  else report("a_idle_quiet");

  a_flush_event :
  assert property (disable iff (!rst_n || !rst_q) keep_flush || abort |=> evt_cache_flush)
  else report("a_flush_event");

  // Every table copy's request registers carry the write and walk read that the keep unit's
  // own state implies.
  for (genvar c = 0; c < 3; c++) begin : g_keep_copy
    a_keep_write_copy :
    assert property (disable iff (!rst_n || !rst_q)
        vd_cache.u_keep.copy_wr_en_reg[c] ==
        (vd_cache.u_keep.tw_valid_reg && vd_cache.u_keep.write_slot == c) &&
        (vd_cache.u_keep.copy_wr_en_reg[c] -> vd_cache.u_keep.copy_wr_addr_reg[c] ==
         vd_cache.u_keep.tw_index_reg))
    else report("a_keep_write_copy");

    a_keep_read_copy :
    assert property (disable iff (!rst_n || !rst_q)
        vd_cache.u_keep.copy_rd_en_reg[c] == vd_cache.u_keep.walk_read &&
        (vd_cache.u_keep.copy_rd_en_reg[c] -> vd_cache.u_keep.copy_rd_addr_reg[c] ==
         vd_cache.u_keep.walk_index_reg))
    else report("a_keep_read_copy");
  end

  // A job kept while it reads port 1 reads it at the resident set's offset.
  a_keep_row1 :
  assert property (disable iff (!rst_n || !rst_q)
      vd_cache.u_keep.state_reg == 2'd3 && !vd_cache.u_keep.refuse_reg &&
      vd_cache.u_keep.slot_port1_reg[vd_cache.u_keep.job_slot] |->
      vd_cache.u_keep.slot_row1_reg[vd_cache.u_keep.job_slot] ==
      vd_cache.u_keep.slot_row1_reg[vd_cache.u_keep.resident_slot_reg])
  else report("a_keep_row1");

  // FIRST-FILL RACE
  // A lookup whose row is valid in its set, unevicted and of the current epoch, misses while a
  // first fill beat of its set is in the fill's stage 3. Such lookups are counted against all
  // compares of the run and reported at its end.
  longint lookups;
  longint race_misses;

  initial begin
    lookups = 0;
    race_misses = 0;
  end

  always @(posedge clk) begin
    if (rst_n && !abort && s2_valid_reg && s2_lookup) begin
      lookups <= lookups + 1;
      if (vd_cache.s2_match != 4'd0 && vd_cache.s2_epoch_reg == vd_cache.epoch_reg &&
          vd_cache.fill_first_valid &&
          vd_cache.fill_first_set == vd_cache.s2_set[WORD_W-1:0]) begin
        race_misses <= race_misses + 1;
      end
    end
  end

  final begin
    if (lookups != 0) begin
      $display("MEASURE cache_first_fill_race_misses %0d of %0d lookups (%.4f%%)", race_misses,
               lookups, 100.0 * real'(race_misses) / real'(lookups));
    end
  end

  // COVER POINTS
  c_miss_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_cache.u_miss.in_ready);

  c_race_keep_epoch :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_cache.s2_valid_reg && vd_cache.s2_lookup &&
                vd_cache.s2_epoch_reg != vd_cache.epoch_reg);

  c_race_first_fill :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_cache.s2_valid_reg && vd_cache.s2_lookup && vd_cache.fill_first_valid &&
                vd_cache.fill_first_set == vd_cache.s2_set[WORD_W-1:0]);

  c_lookup_after_evict :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_cache.s2_valid_reg && vd_cache.prev_evict_reg &&
                vd_cache.prev_evict_set_reg == vd_cache.s2_set[WORD_W-1:0]);

  c_evict_valid_line :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) vd_cache.evict_valid && vd_cache.evict_held);

  c_commit_held :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) vd_cache.commit_held);

  c_way_pinned :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) |vd_cache.pinned);

endmodule

// The fill unit and the hit queue have their checkers beside the cache's.
/* verilator lint_off DECLFILENAME */
module vd_cache_fill_sva #(
    parameter int WORD_W = 10
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic flush,

    input logic       fb_valid,
    input logic [7:0] fb_entry,
    input logic [2:0] fb_beat,
    input logic       fb_err,
    input logic       fb_last,
    input logic       fx_valid,
    input logic [7:0] fx_entry,

    input logic              s3_valid_reg,
    input logic [       7:0] s3_entry_reg,
    input logic [       2:0] s3_beat_reg,
    input logic              s3_err_reg,
    input logic              s3_last_reg,
    input logic [       3:0] s3_mask_reg,
    input logic              s3_expire_reg,
    input logic [       7:0] s3_expire_entry_reg,
    input logic              beat_live,
    input logic              allocate,
    input logic              continue_beat,
    input logic [       1:0] choice,
    input logic [       3:0] pinned,
    input logic [       3:0] filling,
    input logic              entry_busy,
    input logic              key_resident,
    input logic [WORD_W-1:0] s3_set,
    input logic [     255:0] fill_busy_reg,
    input logic [     255:0] fill_commit_reg,
    input logic [WORD_W-1:0] fill_set           [256],
    input logic [       1:0] fill_way           [256],
    input logic              commit_now,
    input logic [       7:0] commit_entry,
    input logic [       1:0] commit_way,
    input logic [WORD_W-1:0] commit_set,
    input logic              write_valid
);

  // rst_n at the last edge, low until the first reset. A disable condition reads rst_n after the
  // edge, so a reset of one edge needs this to cover the checks that span it, and a unit's reset
  // copy is unknown until the pin reaches it.
  logic reset_seen;
  logic rst_q;
  initial begin
    reset_seen = 1'b0;
    rst_q = 1'b0;
  end
  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
    rst_q <= rst_n === 1'b1 && reset_seen;
  end

  default clocking cb @(posedge clk);
  endclocking

  int failures = 0;

  function automatic void report(string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  // BEAT HISTORY PER ENTRY
  // Shadow of what stage 2 saw for each miss entry since its first beat.
  logic [255:0] started;
  logic [255:0] clean;
  logic [255:0] ended;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      started <= '0;
      clean   <= '0;
      ended   <= '0;
    end else begin
      if (beat_live && s3_beat_reg == 3'd0) begin
        started[s3_entry_reg] <= 1'b1;
        clean[s3_entry_reg]   <= !s3_err_reg;
        ended[s3_entry_reg]   <= s3_last_reg;
      end else if (beat_live) begin
        if (s3_err_reg) clean[s3_entry_reg] <= 1'b0;
        if (s3_last_reg) ended[s3_entry_reg] <= 1'b1;
      end
      if (s3_expire_reg) begin
        clean[s3_expire_entry_reg] <= 1'b0;
      end
    end
  end

  // VICTIM
  a_victim_allowed :
  assert property (disable iff (!rst_n || !rst_q) allocate |-> s3_mask_reg[choice] && !pinned[choice] &&
                   !filling[choice])
  else report("a_victim_allowed");

  // Two fills never write one line.
  logic fill_clash;

  always_comb begin
    fill_clash = 1'b0;
    if (allocate) begin
      for (int e = 0; e < 256; e++) begin
        if (fill_busy_reg[e] && fill_set[e] == s3_set && fill_way[e] == choice) fill_clash = 1'b1;
      end
    end
  end

  a_fill_distinct :
  assert property (disable iff (!rst_n || !rst_q) allocate |-> !fill_clash)
  else report("a_fill_distinct");

  a_entry_free :
  assert property (disable iff (!rst_n || !rst_q) allocate |-> !entry_busy && !key_resident)
  else report("a_entry_free");

  a_live_valid :
  assert property (disable iff (!rst_n || !rst_q) beat_live |-> s3_valid_reg)
  else report("a_live_valid");

  a_first_beat_only :
  assert property (disable iff (!rst_n || !rst_q) allocate |-> s3_beat_reg == 3'd0 && !s3_err_reg)
  else report("a_first_beat_only");

  // COMMIT
  a_commit_clean :
  assert property (disable iff (!rst_n || !rst_q) commit_now && !flush |-> started[commit_entry] &&
                   clean[commit_entry] && ended[commit_entry])
  else report("a_commit_clean");

  a_commit_busy :
  assert property (disable iff (!rst_n || !rst_q) (fill_commit_reg & ~fill_busy_reg) == '0)
  else report("a_commit_busy");

  a_write_live :
  assert property (disable iff (!rst_n || !rst_q) write_valid |-> beat_live && (allocate || continue_beat))
  else report("a_write_live");

  // INPUTS
  a_fb_known :
  assert property (disable iff (!rst_n || !rst_q) !$isunknown(
      {fb_valid, fx_valid}
  ) && (fb_valid -> !$isunknown(
      {fb_entry, fb_beat, fb_err, fb_last}
  )) && (fx_valid -> !$isunknown(
      fx_entry
  )))
  else report("a_fb_known");

  a_commit_known :
  assert property (disable iff (!rst_n || !rst_q) commit_now |-> !$isunknown(
      {commit_way, commit_set}
  ))
  else report("a_commit_known");

  // EARLY MATCH
  // The matches and entry bits registered in stage 2 must equal the compare of stage 3's own
  // set, key and entry against the history and the table, wherever a history entry is valid.
  logic [2:0] late_alloc_set;
  logic [2:0] late_alloc_key;
  logic [1:0] late_commit_set;
  logic [1:0] late_push_set;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      late_alloc_set[k] = vd_cache_fill.hist_set_reg[k] == s3_set;
      late_alloc_key[k] = vd_cache_fill.hist_tag_reg[k] == vd_cache_fill.s3_tag_reg;
    end
    for (int k = 0; k < 2; k++) begin
      late_commit_set[k] = vd_cache_fill.hist_commit_set_reg[k] == s3_set;
      late_push_set[k]   = vd_cache_fill.hist_push_set_reg[k] == s3_set;
    end
  end

  a_early_alloc_match :
  assert property (disable iff (!rst_n || !rst_q) s3_valid_reg |->
      (vd_cache_fill.hist_alloc_reg & (vd_cache_fill.s3_alloc_set_reg ^ late_alloc_set)) == 3'd0 &&
      (vd_cache_fill.hist_alloc_reg & late_alloc_set &
       (vd_cache_fill.s3_alloc_key_reg ^ late_alloc_key)) == 3'd0)
  else report("a_early_alloc_match");

  a_early_commit_push_match :
  assert property (disable iff (!rst_n || !rst_q) s3_valid_reg |->
      (vd_cache_fill.hist_commit_reg & (vd_cache_fill.s3_commit_set_reg ^ late_commit_set)) ==
      2'd0 && (vd_cache_fill.hist_push_reg & (vd_cache_fill.s3_push_set_reg ^ late_push_set)) ==
      2'd0)
  else report("a_early_commit_push_match");

  a_early_entry_state :
  assert property (disable iff (!rst_n || !rst_q) s3_valid_reg |->
      vd_cache_fill.s3_entry_busy_reg == fill_busy_reg[s3_entry_reg] &&
      vd_cache_fill.s3_entry_due_reg == (fill_commit_reg[s3_entry_reg] ||
      (vd_cache_fill.cand_valid_reg && vd_cache_fill.cand_index_reg == s3_entry_reg)))
  else report("a_early_entry_state");

  // SIDE TAG REQUEST COPIES
  // Each way's copies carry the request that the history and stage 1 imply.
  for (genvar w = 0; w < 4; w++) begin : g_side_copy
    a_side_write_copy :
    assert property (disable iff (!rst_n || !rst_q)
        vd_cache_fill.side_wr_en_reg[w] ==
        (vd_cache_fill.alloc_write && vd_cache_fill.hist_way_reg[0] == w) &&
        (vd_cache_fill.side_wr_en_reg[w] -> vd_cache_fill.side_wr_addr_reg[w] ==
         vd_cache_fill.hist_set_reg[0] && vd_cache_fill.side_wr_data_reg[w] ==
         vd_cache_fill.hist_tag_reg[0]))
    else report("a_side_write_copy");

    a_side_read_copy :
    assert property (disable iff (!rst_n || !rst_q)
        vd_cache_fill.side_rd_en_reg[w] ==
        (vd_cache_fill.s1_valid_reg && vd_cache_fill.s1_beat_reg == 3'd0) &&
        (vd_cache_fill.side_rd_en_reg[w] -> vd_cache_fill.side_rd_addr_reg[w] ==
         vd_cache_fill.s1_set))
    else report("a_side_read_copy");
  end

  // FILL MONITOR
  // A clean first beat of the current epoch with a nonzero mask is eligible for a line. Those
  // left without one are counted by reason and reported at the end of the run.
  longint eligible;
  longint unallocated;
  longint no_entry;
  longint resident;
  longint no_way;
  logic   eligible_beat;

  // The counts run across resets, so they start from zero once
  initial begin
    eligible = 0;
    unallocated = 0;
    no_entry = 0;
    resident = 0;
    no_way = 0;
  end

  assign eligible_beat = beat_live && s3_beat_reg == 3'd0 && !s3_err_reg && s3_mask_reg != 4'd0;

  always @(posedge clk) begin
    if (rst_n && !abort && eligible_beat) begin
      eligible <= eligible + 1;
      if (!allocate) begin
        unallocated <= unallocated + 1;
        if (entry_busy) no_entry <= no_entry + 1;
        else if (key_resident) resident <= resident + 1;
        else no_way <= no_way + 1;
      end
    end
  end

  final begin
    if (eligible != 0) begin
      $display("MEASURE cache_fill_eligible %0d", eligible);
      $display("MEASURE cache_fill_unallocated %0d (entry busy %0d, row resident %0d, no way %0d)",
               unallocated, no_entry, resident, no_way);
      $display("MEASURE cache_fill_unallocated_share %.4f", real'(unallocated) / real'(eligible));
    end
  end

  // COVER POINTS
  c_fill_poisoned :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) |vd_cache_fill.fill_poison_reg);

  c_commits_waiting :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) $countones(
      vd_cache_fill.fill_commit_reg
  ) > 1);

endmodule

module vd_cache_hitq_sva #(
    parameter int DEPTH   = 8,
    parameter int COUNT_W = 4,
    parameter int WORD_W  = 10
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_valid,
    input logic [  DEPTH-1:0] hit_valid_reg,
    input logic [COUNT_W-1:0] count_reg,
    input logic               read_issue,
    input logic               pop,
    input logic [        3:0] buf_full,
    input logic [        3:0] buf_write,
    input logic [        3:0] way_read,
    input logic               fill_valid,
    input logic [        1:0] fill_way,
    input logic [        2:0] out_count,
    input logic               out_push,
    input logic [        1:0] head_way,
    input logic [ WORD_W-1:0] head_word,
    input logic [        1:0] buf_valid    [4],
    input logic [ WORD_W-1:0] buf_word     [4][2]
);

  // rst_n at the last edge, low until the first reset. A disable condition reads rst_n after the
  // edge, so a reset of one edge needs this to cover the checks that span it, and a unit's reset
  // copy is unknown until the pin reaches it.
  logic reset_seen;
  logic rst_q;
  initial begin
    reset_seen = 1'b0;
    rst_q = 1'b0;
  end
  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
    rst_q <= rst_n === 1'b1 && reset_seen;
  end

  default clocking cb @(posedge clk);
  endclocking

  int failures = 0;

  function automatic void report(string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  // PINS
  a_pins_balance :
  assert property (disable iff (!rst_n || !rst_q) int'(count_reg) == $countones(hit_valid_reg))
  else report("a_pins_balance");

  a_no_overflow :
  assert property (disable iff (!rst_n || !rst_q) push_valid |-> int'(count_reg) < DEPTH || pop)
  else report("a_no_overflow");

  a_pop_after_read :
  assert property (disable iff (!rst_n || !rst_q) pop |-> read_issue)
  else report("a_pop_after_read");

  // DATA PORTS
  a_port_single :
  assert property (disable iff (!rst_n || !rst_q) (buf_write & way_read) == 4'd0)
  else report("a_port_single");

  a_buffer_room :
  assert property (disable iff (!rst_n || !rst_q) fill_valid && buf_full[fill_way] |-> buf_write[fill_way])
  else report("a_buffer_room");

  a_full_writes :
  assert property (disable iff (!rst_n || !rst_q) (buf_full & ~buf_write) == 4'd0)
  else report("a_full_writes");

  // A line is committed only after its beats left the buffer, so a hit never reads a word
  // that is still waiting there.
  a_read_not_buffered :
  assert property (disable iff (!rst_n || !rst_q) read_issue |-> !(buf_valid[head_way][0] &&
                   buf_word[head_way][0] == head_word) && !(buf_valid[head_way][1] &&
                   buf_word[head_way][1] == head_word))
  else report("a_read_not_buffered");

  // Each way's bank request registers carry the previous cycle's choice.
  logic [WORD_W-1:0] last_buf_word  [4];
  logic [WORD_W-1:0] last_head_word;

  always_ff @(posedge clk) begin
    for (int k = 0; k < 4; k++) last_buf_word[k] <= buf_word[k][0];
    last_head_word <= head_word;
  end

  for (genvar w = 0; w < 4; w++) begin : g_bank_copy
    a_bank_write_copy :
    assert property (disable iff (!rst_n || !rst_q) buf_write[w] |=> vd_cache_hitq.bank_en_reg[w] &&
                     vd_cache_hitq.bank_we_reg[w] &&
                     vd_cache_hitq.bank_addr_reg[w] == last_buf_word[w])
    else report("a_bank_write_copy");

    a_bank_read_copy :
    assert property (disable iff (!rst_n || !rst_q) way_read[w] |=> vd_cache_hitq.bank_en_reg[w] &&
                     !vd_cache_hitq.bank_we_reg[w] &&
                     vd_cache_hitq.bank_addr_reg[w] == last_head_word)
    else report("a_bank_read_copy");

    a_bank_idle_copy :
    assert property (disable iff (!rst_n || !rst_q) !buf_write[w] && !way_read[w] |=>
                     !vd_cache_hitq.bank_en_reg[w])
    else report("a_bank_idle_copy");
  end

  a_out_room :
  assert property (disable iff (!rst_n || !rst_q) out_push |-> int'(out_count) < 4)
  else report("a_out_room");

  // COVER POINTS
  c_hit_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) &vd_cache_hitq.hit_valid_reg);

  c_fill_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) |vd_cache_hitq.buf_full);

  c_head_blocked :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                |vd_cache_hitq.hit_valid_reg && vd_cache_hitq.head_blocked);

  c_out_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_cache_hitq.u_out.in_ready);

endmodule

bind vd_cache vd_cache_sva #(
    .HIT_DEPTH (HIT_DEPTH),
    .MISS_DEPTH(MISS_DEPTH),
    .WORD_W    (WORD_W),
    .MISS_W    (MISS_W),
    .WAY_WORDS (WAY_WORDS)
) u_cache_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .abort          (abort),
    .idle           (idle),
    .rq_valid       (rq_valid),
    .rq_ready       (rq_ready),
    .mq_valid       (mq_valid),
    .mq_ready       (mq_ready),
    .mq_payload     (miss_out),
    .hb_valid       (hb_valid),
    .hb_ready       (hb_ready),
    .hb_payload     ({hb_slot, hb_gen, hb_beat, hb_weight, hb_mode, hb_last, hb_data}),
    .hb_beat        (hb_beat),
    .hb_low         (hb_data[31:0]),
    .hb_fmt         (hb_fmt),
    .hb_frac        (hb_frac),
    .hb_qhdr        (hb_qhdr),
    .hb_cause       (hb_cause),
    .s0_valid_reg   (s0_valid_reg),
    .s0_advance     (s0_advance),
    .s1_valid_reg   (s1_valid_reg),
    .s2_valid_reg   (s2_valid_reg),
    .s2_hit         (s2_hit),
    .s2_miss        (s2_miss),
    .s2_lookup      (s2_lookup),
    .s2_race        (s2_race),
    .s2_mask_reg    (s2_mask_reg),
    .s2_way         (s2_way),
    .hit_count      (hit_count),
    .miss_count     (miss_count),
    .tag_read       (tag_read),
    .tag_write      (tag_write),
    .keep_flush     (keep_flush),
    .evict_valid    (evict_valid),
    .evict_set      (evict_set),
    .evict_way      (evict_way),
    .evict_key      (u_fill.s3_tag_reg),
    .commit_fire    (commit_fire),
    .commit_set     (commit_set),
    .commit_way     (commit_way),
    .line_valid     (line_valid_reg),
    .fill_busy      (u_fill.fill_busy_reg),
    .fill_set       (u_fill.fill_set_reg),
    .fill_way       (u_fill.fill_way_reg),
    .epoch          (epoch_reg),
    .hit_valid      (u_hitq.hit_valid_reg),
    .hit_epoch      (u_hitq.hit_epoch_reg),
    .hit_set        (u_hitq.hit_set_reg),
    .hit_way        (u_hitq.hit_way_reg),
    .mq_fill        (mq_fill),
    .mq_mask        (mq_fctx[51:48]),
    .evt_cache_hit  (evt_cache_hit),
    .evt_cache_miss (evt_cache_miss),
    .evt_cache_fill (evt_cache_fill),
    .evt_cache_evict(evt_cache_evict),
    .evt_cache_flush(evt_cache_flush)
);

bind vd_cache_fill vd_cache_fill_sva #(
    .WORD_W(WORD_W)
) u_fill_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .abort              (abort),
    .flush              (flush),
    .fb_valid           (fb_valid),
    .fb_entry           (fb_entry),
    .fb_beat            (fb_beat),
    .fb_err             (fb_err),
    .fb_last            (fb_last),
    .fx_valid           (fx_valid),
    .fx_entry           (fx_entry),
    .s3_valid_reg       (s3_valid_reg),
    .s3_entry_reg       (s3_entry_reg),
    .s3_beat_reg        (s3_beat_reg),
    .s3_err_reg         (s3_err_reg),
    .s3_last_reg        (s3_last_reg),
    .s3_mask_reg        (s3_mask_reg),
    .s3_expire_reg      (s3_expire_reg),
    .s3_expire_entry_reg(s3_expire_entry_reg),
    .beat_live          (beat_live),
    .allocate           (allocate),
    .continue_beat      (continue_beat),
    .choice             (choice),
    .pinned             (pinned_now),
    .filling            (filling_now),
    .entry_busy         (entry_busy),
    .key_resident       (key_resident),
    .s3_set             (s3_set_reg),
    .fill_busy_reg      (fill_busy_reg),
    .fill_commit_reg    (fill_commit_reg),
    .fill_set           (fill_set_reg),
    .fill_way           (fill_way_reg),
    .commit_now         (commit_now),
    .commit_entry       (cand_index_reg),
    .commit_way         (commit_way),
    .commit_set         (commit_set),
    .write_valid        (write_valid)
);

bind vd_cache_hitq vd_cache_hitq_sva #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W),
    .WORD_W (WORD_W)
) u_hitq_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .push_valid   (push_valid),
    .hit_valid_reg(hit_valid_reg),
    .count_reg    (count_reg),
    .read_issue   (read_issue),
    .pop          (pop),
    .buf_full     (buf_full),
    .buf_write    (buf_write),
    .way_read     (way_read),
    .fill_valid   (fill_valid),
    .fill_way     (fill_way),
    .out_count    (out_count),
    .out_push     (data_valid_reg),
    .head_way     (head_way),
    .head_word    (head_word),
    .buf_valid    (buf_valid_reg),
    .buf_word     (buf_word_reg)
);
