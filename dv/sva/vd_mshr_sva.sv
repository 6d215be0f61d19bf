// Checkers for the miss tracker and its key match, walker and index queues.
`include "vd_defines.vh"
module vd_mshr_sva #(
    parameter int NUM_READS = 256,
    parameter int INDEX_W   = 8,
    parameter int ENTRY_CW  = 9,
    parameter int NODE_CW   = 10
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     abort,
    input logic                     idle,
    input logic                     init_done,
    input logic                     oldest_valid,
    input logic [   `VD_SLOT_W-1:0] oldest_slot,
    input logic                     mq_valid,
    input logic                     mq_ready,
    input logic [   `VD_SLOT_W-1:0] mq_slot,
    input logic [    `VD_GEN_W-1:0] mq_gen,
    input logic [  `VD_BEATS_W-1:0] mq_beats,
    input logic [    `VD_FMT_W-1:0] mq_fmt,
    input logic [   `VD_FRAC_W-1:0] mq_frac,
    input logic                     ar_valid,
    input logic                     ar_ready,
    input logic [  `VD_ENTRY_W-1:0] ar_entry,
    input logic [   `VD_ADDR_W-1:0] ar_addr,
    input logic [  `VD_BEATS_W-1:0] ar_beats,
    input logic                     ar_port,
    input logic                     ar_start0,
    input logic [  `VD_ENTRY_W-1:0] ar_start0_entry,
    input logic                     ar_start1,
    input logic [  `VD_ENTRY_W-1:0] ar_start1_entry,
    input logic                     wd_valid,
    input logic                     wd_ready,
    input logic [  `VD_ENTRY_W-1:0] wd_entry,
    input logic                     ar_cancel_reg,
    input logic [      INDEX_W-1:0] ar_entry_reg,
    input logic                     walk_free_reg,
    input logic                     rb_valid,
    input logic                     rb_ready,
    input logic [      INDEX_W-1:0] rb_index,
    input logic                     rb_last,
    input logic                     pb_valid,
    input logic                     pb_ready,
    input logic [   `VD_SLOT_W-1:0] pb_slot,
    input logic [    `VD_GEN_W-1:0] pb_gen,
    input logic [   `VD_BEAT_W-1:0] pb_beat,
    input logic [`VD_ROWDATA_W-1:0] pb_data,
    input logic [    `VD_WGT_W-1:0] pb_weight,
    input logic [   `VD_MODE_W-1:0] pb_mode,
    input logic [    `VD_FMT_W-1:0] pb_fmt,
    input logic [   `VD_FRAC_W-1:0] pb_frac,
    input logic [   `VD_QHDR_W-1:0] pb_qhdr,
    input logic [  `VD_CAUSE_W-1:0] pb_cause,
    input logic                     pb_last,
    input logic                     alloc,
    input logic                     append,
    input logic [      INDEX_W-1:0] target,
    input logic [      INDEX_W-1:0] free_entry,
    input logic [   `VD_SLOT_W-1:0] s2_slot,
    input logic                     ar_queue_ready,
    input logic                     ar_issue,
    input logic [      INDEX_W-1:0] ar_queue_entry,
    input logic                     free_entry_valid,
    input logic [     ENTRY_CW-1:0] free_entry_count,
    input logic                     free_entry_push,
    input logic                     free_node_valid,
    input logic [      NODE_CW-1:0] free_node_count,
    input logic                     node_free_valid,
    input logic                     expire_valid,
    input logic [      INDEX_W-1:0] expire_entry,
    input logic [     ENTRY_CW-1:0] timeout_count,
    input logic                     timeout_valid,
    input logic                     timeout_pop,
    input logic [      INDEX_W-1:0] timeout_entry,
    input logic [    NUM_READS-1:0] entry_open,
    input logic [    NUM_READS-1:0] entry_live,
    input logic [    NUM_READS-1:0] entry_expired,
    input logic [    NUM_READS-1:0] entry_stale,
    input logic [    NUM_READS-1:0] entry_outstanding,
    input logic [    NUM_READS-1:0] issued_reg,
    input logic [    NUM_READS-1:0] pending_reg,
    input logic [    NUM_READS-1:0] fill_reg,
    input logic                     epoch_clear,
    input logic                     alloc_fill,
    input logic                     fb_valid,
    input logic [  `VD_ENTRY_W-1:0] fb_entry,
    input logic [   `VD_BEAT_W-1:0] fb_beat,
    input logic                     fb_err,
    input logic                     fb_last,
    input logic [   `VD_FCTX_W-1:0] fb_fctx,
    input logic                     fx_valid,
    input logic [  `VD_ENTRY_W-1:0] fx_entry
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

  localparam int NODE_COUNT = 2 * NUM_READS;
  localparam int RESERVE = 8;
  localparam logic [`VD_CAUSE_W-1:0] CAUSE_ROW_ERR = 1 << `VD_CAUSE_ROW_ERR;
  localparam logic [`VD_CAUSE_W-1:0] CAUSE_TIMEOUT = 1 << `VD_CAUSE_ROW_TIMEOUT;

  default clocking cb @(posedge clk);
  endclocking

  int failures = 0;

  function automatic void report(string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  wire [NUM_READS-1:0] entry_used = entry_live | entry_expired | entry_stale;
  wire                 s2_oldest = oldest_valid && (oldest_slot == s2_slot);

  // HANDSHAKES DRIVEN
  a_no_x :
  assert property (disable iff (!rst_n || !rst_q) !$isunknown(
      {mq_ready, ar_valid, rb_ready, pb_valid, idle, init_done, fb_valid, fx_valid}
  ))
  else report("a_no_x");

  // The read in the AR register is taken back at an abort.
  a_ar_held :
  assert property (disable iff (!rst_n || !rst_q) ar_valid && !ar_ready && !abort |=> ar_valid)
  else report("a_ar_held");

  a_ar_stable :
  assert property (disable iff (!rst_n || !rst_q) ar_valid && !ar_ready && !abort |=> $stable(
      {ar_entry, ar_addr, ar_beats, ar_port}
  ))
  else report("a_ar_stable");

  a_ar_known :
  assert property (disable iff (!rst_n || !rst_q) ar_valid |-> !$isunknown(
      {ar_entry, ar_addr, ar_beats, ar_port}
  ))
  else report("a_ar_known");

  a_ar_cancelled :
  assert property (disable iff (!rst_n || !rst_q) abort |=> !ar_valid)
  else report("a_ar_cancelled");

  a_pb_held :
  assert property (disable iff (!rst_n || !rst_q) pb_valid && !pb_ready |=> pb_valid)
  else report("a_pb_held");

  a_pb_stable :
  assert property (disable iff (!rst_n || !rst_q) pb_valid && !pb_ready |=> $stable(
      {pb_slot, pb_gen, pb_beat, pb_data, pb_weight, pb_mode, pb_cause, pb_last}
  ))
  else report("a_pb_stable");

  a_pb_format_stable :
  assert property (disable iff (!rst_n || !rst_q) pb_valid && !pb_ready |=> $stable(
      {pb_fmt, pb_frac, pb_qhdr}
  ))
  else report("a_pb_format_stable");

  a_pb_known :
  assert property (disable iff (!rst_n || !rst_q) pb_valid |-> !$isunknown(
      {pb_slot, pb_gen, pb_beat, pb_weight, pb_mode, pb_fmt, pb_frac, pb_qhdr, pb_cause, pb_last}
  ))
  else report("a_pb_known");

  a_no_ready_before_init :
  assert property (disable iff (!rst_n || !rst_q) !init_done |-> !mq_ready && !rb_ready)
  else report("a_no_ready_before_init");

  // RECORDS
  a_pb_cause :
  assert property (disable iff (!rst_n || !rst_q)
                   pb_valid |-> pb_cause == '0 || pb_cause == CAUSE_ROW_ERR || pb_cause == CAUSE_TIMEOUT)
  else report("a_pb_cause");

  a_flagged_last :
  assert property (disable iff (!rst_n || !rst_q) pb_valid && pb_cause != '0 |-> pb_last)
  else report("a_flagged_last");

  // QUEUES
  a_ar_queue_push :
  assert property (disable iff (!rst_n || !rst_q) alloc |-> ar_queue_ready)
  else report("a_ar_queue_push");

  a_entry_pop :
  assert property (disable iff (!rst_n || !rst_q) alloc |-> free_entry_valid)
  else report("a_entry_pop");

  a_node_pop :
  assert property (disable iff (!rst_n || !rst_q) alloc || append |-> free_node_valid)
  else report("a_node_pop");

  a_entry_push :
  assert property (disable iff (!rst_n || !rst_q) free_entry_push |-> int'(free_entry_count) < NUM_READS)
  else report("a_entry_push");

  a_node_push :
  assert property (disable iff (!rst_n || !rst_q) node_free_valid && !abort |-> int'(free_node_count) < NODE_COUNT)
  else report("a_node_push");

  a_timeout_push :
  assert property (disable iff (!rst_n || !rst_q) expire_valid |-> int'(timeout_count) < NUM_READS)
  else report("a_timeout_push");

  a_timeout_pop :
  assert property (disable iff (!rst_n || !rst_q) timeout_pop |-> timeout_valid)
  else report("a_timeout_pop");

  // ENTRY INVARIANTS
  a_free_count :
  assert property (disable iff (!rst_n || !rst_q) int'(free_entry_count) == NUM_READS - $countones(
      entry_used
  ))
  else report("a_free_count");

  a_alloc_free :
  assert property (disable iff (!rst_n || !rst_q) alloc |-> !entry_used[target])
  else report("a_alloc_free");

  // The entry and fill RAMs are written at the free list's head.
  a_alloc_head :
  assert property (disable iff (!rst_n || !rst_q) alloc |-> target == free_entry)
  else report("a_alloc_head");

  a_append_open :
  assert property (disable iff (!rst_n || !rst_q) append |-> entry_open[target])
  else report("a_append_open");

  a_one_action :
  assert property (disable iff (!rst_n || !rst_q) !(alloc && append))
  else report("a_one_action");

  a_beat_issued :
  assert property (disable iff (!rst_n || !rst_q) rb_valid |-> entry_used[rb_index] && issued_reg[rb_index])
  else report("a_beat_issued");

  // WITHDRAWN AND CANCELLED READS
  // Their entries went stale at the abort and never started, so they wait for no response.
  a_withdraw_stale :
  assert property (disable iff (!rst_n || !rst_q) wd_valid && wd_ready |->
                   int'(wd_entry) < NUM_READS && entry_stale[wd_entry[INDEX_W-1:0]] &&
                   !issued_reg[wd_entry[INDEX_W-1:0]])
  else report("a_withdraw_stale");

  a_cancel_stale :
  assert property (disable iff (!rst_n || !rst_q) ar_cancel_reg |->
                   entry_stale[ar_entry_reg] && !issued_reg[ar_entry_reg])
  else report("a_cancel_stale");

  // The free list takes one entry a cycle, and the walker's frees never wait.
  a_free_one_source :
  assert property (disable iff (!rst_n || !rst_q) wd_valid && wd_ready |-> !walk_free_reg && !ar_cancel_reg)
  else report("a_free_one_source");

  a_start_used :
  assert property (disable iff (!rst_n || !rst_q)
                   (ar_start0 |-> int'(ar_start0_entry) < NUM_READS &&
                    entry_used[ar_start0_entry[INDEX_W-1:0]]) and
                   (ar_start1 |-> int'(ar_start1_entry) < NUM_READS &&
                    entry_used[ar_start1_entry[INDEX_W-1:0]]))
  else report("a_start_used");

  a_issue_live :
  assert property (disable iff (!rst_n || !rst_q) ar_issue |-> entry_used[ar_queue_entry] && !entry_stale[ar_queue_entry])
  else report("a_issue_live");

  a_expire_outstanding :
  assert property (disable iff (!rst_n || !rst_q) expire_valid |-> entry_outstanding[expire_entry])
  else report("a_expire_outstanding");

  a_timeout_pending :
  assert property (disable iff (!rst_n || !rst_q) timeout_pop |-> pending_reg[timeout_entry])
  else report("a_timeout_pending");

  a_pending_held :
  assert property (disable iff (!rst_n || !rst_q) int'(timeout_count) == $countones(pending_reg))
  else report("a_pending_held");

  a_abort_stales :
  assert property (disable iff (!rst_n || !rst_q) abort |=> (entry_live | entry_expired) == '0)
  else report("a_abort_stales");

  // CREDIT RESERVE
  a_entry_reserve :
  assert property (disable iff (!rst_n || !rst_q) alloc && !s2_oldest |-> int'(free_entry_count) > RESERVE)
  else report("a_entry_reserve");

  a_node_reserve :
  assert property (disable iff (!rst_n || !rst_q) (alloc || append) && !s2_oldest |-> int'(free_node_count) > RESERVE)
  else report("a_node_reserve");

  // FILL TAP
  // Beats of one fill entry reach the cache in order from beat 0, and a new allocation starts
  // the count again.
  logic [`VD_BEAT_W-1:0] fill_next_beat[NUM_READS];

  always @(posedge clk) begin
    for (int index = 0; index < NUM_READS; index++) begin
      if (!rst_n || (alloc && int'(target) == index)) fill_next_beat[index] <= 3'd0;
      else if (fb_valid && int'(fb_entry) == index) fill_next_beat[index] <= fb_beat + 3'd1;
    end
  end

  a_fb_taken :
  assert property (disable iff (!rst_n || !rst_q) fb_valid |-> rb_valid && rb_ready && !abort)
  else report("a_fb_taken");

  a_fb_live :
  assert property (disable iff (!rst_n || !rst_q) fb_valid |-> entry_live[rb_index] && fill_reg[rb_index])
  else report("a_fb_live");

  a_fb_entry :
  assert property (disable iff (!rst_n || !rst_q) fb_valid |-> int'(fb_entry) == int'(rb_index))
  else report("a_fb_entry");

  a_fb_order :
  assert property (disable iff (!rst_n || !rst_q) fb_valid |-> fb_beat == fill_next_beat[rb_index])
  else report("a_fb_order");

  a_fb_known :
  assert property (disable iff (!rst_n || !rst_q) fb_valid |-> !$isunknown(
      {fb_entry, fb_beat, fb_err, fb_last, fb_fctx}
  ))
  else report("a_fb_known");

  a_fx_expire :
  assert property (disable iff (!rst_n || !rst_q) fx_valid |-> expire_valid && int'(fx_entry) == int'(expire_entry)
                   && fill_reg[expire_entry])
  else report("a_fx_expire");

  a_fill_on_alloc :
  assert property (disable iff (!rst_n || !rst_q) alloc_fill |-> alloc && !epoch_clear)
  else report("a_fill_on_alloc");

  a_epoch_clears :
  assert property (disable iff (!rst_n || !rst_q) epoch_clear |=> fill_reg == '0)
  else report("a_epoch_clears");

  // Only an allocation with a fill sets a flag, one entry at a time.
  a_fill_set_by_alloc :
  assert property (disable iff (!rst_n || !rst_q) $countones(
      fill_reg & ~$past(fill_reg)
  ) <= ($past(
      alloc_fill
  ) ? 1 : 0))
  else report("a_fill_set_by_alloc");

  // REQUESTER BOOK
  // The book counts the requests of the current generation in each slot and their records.
  // Waiting requests of one slot share a row length, so a data record of beat b needs a request
  // with one more record of beat b - 1 than of beat b. Where the row lengths differ, the longest
  // bounds the beat and the last flag is left to the scoreboard. Records of older generations
  // are dropped by the pool and are not counted.
  localparam int SLOTS = 64;
  localparam int BEATS = 8;

  logic [`VD_GEN_W-1:0] book_gen;
  int unsigned book_taken[SLOTS];
  int unsigned book_ended[SLOTS];
  int unsigned book_beat[SLOTS][BEATS];
  logic [`VD_BEATS_W-1:0] book_beats[SLOTS];
  logic [SLOTS-1:0] book_mixed;  // waiting requests differ in row length
  logic [`VD_FMT_W-1:0] book_fmt[SLOTS];
  logic [`VD_FRAC_W-1:0] book_frac[SLOTS];
  logic [SLOTS-1:0] book_formats;  // waiting requests differ in format or F
  int unsigned book_waiting;
  logic [NUM_READS-1:0] id_busy;  // read issued, last beat not yet taken

  wire mq_current = mq_valid && mq_ready && !abort && (mq_gen == book_gen);
  wire pb_current = pb_valid && pb_ready && !abort && (pb_gen == book_gen);
  wire pb_data_record = pb_current && (pb_cause == '0);
  wire pb_ended = pb_current && pb_last;
  wire mq_fire = mq_valid && mq_ready;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        book_taken[slot] <= 0;
        book_ended[slot] <= 0;
        book_beats[slot] <= 4'd0;
        for (int beat = 0; beat < BEATS; beat++) book_beat[slot][beat] <= 0;
      end
      book_mixed   <= '0;
      book_formats <= '0;
      book_waiting <= 0;
    end else begin
      if (mq_current) begin
        book_taken[mq_slot] <= book_taken[mq_slot] + 1;
        if (book_taken[mq_slot] == book_ended[mq_slot]) begin
          book_beats[mq_slot] <= mq_beats;
          book_mixed[mq_slot] <= 1'b0;
        end else if (book_beats[mq_slot] != mq_beats) begin
          book_mixed[mq_slot] <= 1'b1;
          if (mq_beats > book_beats[mq_slot]) book_beats[mq_slot] <= mq_beats;
        end
        if (book_taken[mq_slot] == book_ended[mq_slot]) begin
          book_fmt[mq_slot]     <= mq_fmt;
          book_frac[mq_slot]    <= mq_frac;
          book_formats[mq_slot] <= 1'b0;
        end else if (book_fmt[mq_slot] != mq_fmt || book_frac[mq_slot] != mq_frac) begin
          book_formats[mq_slot] <= 1'b1;
        end
      end
      if (pb_data_record) book_beat[pb_slot][pb_beat] <= book_beat[pb_slot][pb_beat] + 1;
      if (pb_ended) book_ended[pb_slot] <= book_ended[pb_slot] + 1;
      book_waiting <= book_waiting + (mq_current ? 1 : 0) - (pb_ended ? 1 : 0);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) book_gen <= 3'd0;
    else if (abort) book_gen <= book_gen + 3'd1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      id_busy <= '0;
    end else begin
      if (rb_valid && rb_ready && rb_last) id_busy[rb_index] <= 1'b0;
      if (wd_valid && wd_ready) id_busy[wd_entry[INDEX_W-1:0]] <= 1'b0;
      if (ar_valid && ar_ready && int'(ar_entry) < NUM_READS)
        id_busy[ar_entry[INDEX_W-1:0]] <= 1'b1;
    end
  end

  a_book_waiting :
  assert property (disable iff (!rst_n || !rst_q) pb_current |-> book_ended[pb_slot] < book_taken[pb_slot])
  else report("a_book_waiting");

  a_book_beat_range :
  assert property (disable iff (!rst_n || !rst_q) pb_data_record |-> 4'(pb_beat) < book_beats[pb_slot])
  else report("a_book_beat_range");

  a_book_first_beat :
  assert property (disable iff (!rst_n || !rst_q)
                   pb_data_record && pb_beat == 3'd0 |-> book_beat[pb_slot][0] < book_taken[pb_slot])
  else report("a_book_first_beat");

  a_book_beat_order :
  assert property (disable iff (!rst_n || !rst_q) pb_data_record && pb_beat != 3'd0 |->
                   book_beat[pb_slot][pb_beat] < book_beat[pb_slot][pb_beat-3'd1])
  else report("a_book_beat_order");

  a_book_last_beat :
  assert property (disable iff (!rst_n || !rst_q) pb_data_record && !book_mixed[pb_slot] |->
                   pb_last == (4'(pb_beat) == book_beats[pb_slot] - 4'd1))
  else report("a_book_last_beat");

  // A bag reads one table, so its records share a format and F. Where the requests of a slot
  // differ, the scoreboard checks each record against its own request.
  a_book_format :
  assert property (disable iff (!rst_n || !rst_q) pb_current && !book_formats[pb_slot] |->
                   pb_fmt == book_fmt[pb_slot] && pb_frac == book_frac[pb_slot])
  else report("a_book_format");

  a_book_flagged_last :
  assert property (disable iff (!rst_n || !rst_q) pb_current && pb_cause != '0 |-> pb_last)
  else report("a_book_flagged_last");

  // The idle flag is registered, so a request taken in the cycle before is not yet part of it.
  a_book_idle :
  assert property (disable iff (!rst_n || !rst_q) idle && !$past(mq_fire) |-> book_waiting == 0)
  else report("a_book_idle");

  a_ar_free_id :
  assert property (disable iff (!rst_n || !rst_q)
                   ar_valid && ar_ready |-> int'(ar_entry) < NUM_READS && !id_busy[ar_entry[INDEX_W-1:0]])
  else report("a_ar_free_id");

  // IDLE
  a_idle_empty :
  assert property (disable iff (!rst_n || !rst_q) idle |-> $past(entry_used) == '0)
  else report("a_idle_empty");

  a_idle_nodes :
  assert property (disable iff (!rst_n || !rst_q) idle |-> int'($past(
      free_node_count
  )) == NODE_COUNT)
  else report("a_idle_nodes");

  // COVER POINTS
  c_request_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_mshr.req_in_ready);

  c_ar_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !ar_queue_ready);

  c_entries_at_reserve :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) int'(free_entry_count) == `VD_CREDIT_RESERVE);

  c_entries_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) free_entry_count == 0);

  c_nodes_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) free_node_count == 0);

  c_timeout_walk :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) timeout_valid && timeout_pop);

  c_ar_cancelled :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) ar_cancel_reg);

endmodule

// Key match stages.
// The tracker's checkers share one file with its submodules' checkers.
/* verilator lint_off DECLFILENAME */
module vd_mshr_cam_sva #(
    parameter int NUM_READS = 256,
    parameter int INDEX_W   = 8
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 abort,
    input logic                 s2_valid_reg,
    input logic [NUM_READS-1:0] s2_match_reg,
    input logic                 req_valid,
    input logic                 req_pop,
    input logic                 alloc,
    input logic                 append,
    input logic [  INDEX_W-1:0] target,
    input logic [  INDEX_W-1:0] hit_index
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

  // The node link is read by hit_index, ahead of the hit decision.
  a_hit_index :
  assert property (disable iff (!rst_n || !rst_q) append |-> hit_index == target)
  else report("a_hit_index");

  a_one_match :
  assert property (disable iff (!rst_n || !rst_q) s2_valid_reg |-> $onehot0(s2_match_reg))
  else report("a_one_match");

  a_pop_valid :
  assert property (disable iff (!rst_n || !rst_q) req_pop |-> req_valid)
  else report("a_pop_valid");

  a_act_valid :
  assert property (disable iff (!rst_n || !rst_q) alloc || append |-> s2_valid_reg && !abort)
  else report("a_act_valid");

  // COVER POINTS
  c_match_closing :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                s2_valid_reg && vd_mshr_cam.still_open && vd_mshr_cam.closing);

  c_reserve_holds_entry :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                s2_valid_reg && !abort && !vd_mshr_cam.hit && !vd_mshr_cam.is_oldest &&
                vd_mshr_cam.free_entry_valid &&
                vd_mshr_cam.free_entry_count <= vd_mshr_cam.ENTRY_RESERVE);

  c_reserve_holds_node :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                s2_valid_reg && !abort && !vd_mshr_cam.is_oldest && vd_mshr_cam.free_node_valid &&
                vd_mshr_cam.free_node_count <= vd_mshr_cam.NODE_RESERVE);

  c_reserve_serves_oldest :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                alloc && vd_mshr_cam.is_oldest &&
                vd_mshr_cam.free_entry_count <= vd_mshr_cam.ENTRY_RESERVE);

  c_bypass_new_entry :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) req_pop && vd_mshr_cam.bypass);

endmodule

// Fan-out walker stages.
module vd_mshr_walk_sva #(
    parameter int NUM_READS = 256,
    parameter int INDEX_W   = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   abort,
    input logic [    INDEX_W-1:0] rb_entry,
    input logic [ `VD_BEAT_W-1:0] rb_beat,
    input logic [ `VD_QHDR_W-1:0] rb_header,
    input logic                   rb_err,
    input logic [  NUM_READS-1:0] entry_live,
    input logic                   job_load,
    input logic                   pb_valid,
    input logic [ `VD_QHDR_W-1:0] pb_qhdr,
    input logic [`VD_CAUSE_W-1:0] pb_cause,
    input logic                   pb_ready,
    input logic                   rb_valid,
    input logic                   rb_ready,
    input logic                   take_beat,
    input logic                   take_timeout,
    input logic                   job_valid_reg,
    input logic                   job_first_reg,
    input logic [            5:0] job_left_reg,
    input logic                   job_one_left_reg,
    input logic                   job_issue,
    input logic                   read_valid_reg,
    input logic                   out_ready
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

  a_beat_offered :
  assert property (disable iff (!rst_n || !rst_q) take_beat |-> rb_valid && rb_ready)
  else report("a_beat_offered");

  a_one_source :
  assert property (disable iff (!rst_n || !rst_q) !(take_beat && take_timeout))
  else report("a_one_source");

  a_left_range :
  assert property (disable iff (!rst_n || !rst_q) job_valid_reg |-> job_left_reg != 6'd0 && job_left_reg <= 6'd32)
  else report("a_left_range");

  a_one_left_late :
  assert property (disable iff (!rst_n || !rst_q) job_valid_reg |-> job_one_left_reg == (job_left_reg == 6'd1))
  else report("a_one_left_late");

  // A later node's address is the link in the read data still held by the read stage.
  a_link_held :
  assert property (disable iff (!rst_n || !rst_q) job_issue && !job_first_reg |-> read_valid_reg)
  else report("a_link_held");

  // An abort clears the stages at its edge. It goes in the antecedent, where it is sampled,
  // because a registered abort has already fallen when the disable condition is read.
  a_read_held :
  assert property (disable iff (!rst_n || !rst_q) read_valid_reg && !out_ready && !abort |=> read_valid_reg)
  else report("a_read_held");

  // With the pool ready, a waiting walk reads a node at least every other cycle.
  a_walk_progress :
  assert property (disable iff (!rst_n || !rst_q) (job_valid_reg && pb_ready && !abort) [* 3] |-> job_issue)
  else report("a_walk_progress");

  a_rb_ready_no_x :
  assert property (disable iff (!rst_n || !rst_q) !$isunknown({rb_ready, take_beat, take_timeout}))
  else report("a_rb_ready_no_x");

  // HEADERS
  // A shadow of each entry's header is kept from its first beat, with a flag for an error on
  // any beat so far. Every record of a live entry without an error carries the shadow, which
  // follows the record through the job and read stages and the output buffer.
  typedef struct packed {
    logic                  check;
    logic [`VD_QHDR_W-1:0] header;
  } expect_t;

  logic [`VD_QHDR_W-1:0] shadow_header[NUM_READS];
  logic [NUM_READS-1:0] shadow_bad;
  expect_t job_expect;
  expect_t read_expect;
  expect_t out_expect[$];

  wire beat_first = (rb_beat == '0);
  wire beat_bad = rb_err || (!beat_first && shadow_bad[rb_entry]);
  wire [`VD_QHDR_W-1:0] beat_header = beat_first ? rb_header : shadow_header[rb_entry];
  wire out_push = read_valid_reg && out_ready && !abort;
  wire out_pop = pb_valid && pb_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_bad <= '0;
    end else if (take_beat) begin
      if (beat_first) shadow_header[rb_entry] <= rb_header;
      shadow_bad[rb_entry] <= beat_bad;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_expect  <= '0;
      read_expect <= '0;
      out_expect.delete();
    end else begin
      if (job_load) job_expect <= '{take_beat && entry_live[rb_entry] && !beat_bad, beat_header};
      if (job_issue) read_expect <= job_expect;
      if (out_pop && out_expect.size() != 0) void'(out_expect.pop_front());
      if (out_push) out_expect.push_back(read_expect);
    end
  end

  a_header_record :
  assert property (disable iff (!rst_n || !rst_q) pb_valid && out_expect.size() != 0 && out_expect[0].check
                   |-> pb_cause == '0 && pb_qhdr == out_expect[0].header)
  else report("a_header_record");

  a_header_book :
  assert property (disable iff (!rst_n || !rst_q) pb_valid |-> out_expect.size() != 0)
  else report("a_header_book");

  // COVER POINTS
  c_fanout_limit :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_mshr_walk.job_load && int'(vd_mshr_walk.fanout) == `VD_MAX_FANOUT);

  c_beat_and_timeout :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                rb_valid && vd_mshr_walk.timeout_valid && vd_mshr_walk.load_ok);

  c_out_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !out_ready);

endmodule

// Index queues: free entries, free nodes, expired entries.
module vd_mshr_queue_sva #(
    parameter int COUNT   = 64,
    parameter int COUNT_W = 7
) (
    input logic               clk,
    input logic               rst_n,
    input logic               restart,
    input logic               push,
    input logic               pop,
    input logic               head_valid,
    input logic [COUNT_W-1:0] count,
    input logic               fetch_reg,
    input logic               buffer_in_ready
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

  a_count_range :
  assert property (disable iff (!rst_n || !rst_q) int'(count) <= COUNT)
  else report("a_count_range");

  a_no_push_full :
  assert property (disable iff (!rst_n || !rst_q) push && !restart |-> int'(count) < COUNT)
  else report("a_no_push_full");

  a_no_pop_empty :
  assert property (disable iff (!rst_n || !rst_q) pop && !restart |-> head_valid)
  else report("a_no_pop_empty");

  a_head_counted :
  assert property (disable iff (!rst_n || !rst_q) head_valid |-> count != '0)
  else report("a_head_counted");

  a_buffer_room :
  assert property (disable iff (!rst_n || !rst_q) fetch_reg |-> buffer_in_ready)
  else report("a_buffer_room");

  a_known :
  assert property (disable iff (!rst_n || !rst_q) !$isunknown({push, pop, head_valid}))
  else report("a_known");

endmodule

bind vd_mshr vd_mshr_sva #(
    .NUM_READS(NUM_READS),
    .INDEX_W  (INDEX_W),
    .ENTRY_CW (ENTRY_COUNT_W),
    .NODE_CW  (NODE_COUNT_W)
) u_mshr_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .abort            (abort),
    .idle             (idle),
    .init_done        (init_done),
    .oldest_valid     (oldest_valid),
    .oldest_slot      (oldest_slot),
    .mq_valid         (mq_valid),
    .mq_ready         (mq_ready),
    .mq_slot          (mq_slot),
    .mq_gen           (mq_gen),
    .mq_beats         (mq_beats),
    .mq_fmt           (mq_fmt),
    .mq_frac          (mq_frac),
    .ar_valid         (ar_valid),
    .ar_ready         (ar_ready),
    .ar_entry         (ar_entry),
    .ar_addr          (ar_addr),
    .ar_beats         (ar_beats),
    .ar_port          (ar_port),
    .ar_start0        (ar_start0),
    .ar_start0_entry  (ar_start0_entry),
    .ar_start1        (ar_start1),
    .ar_start1_entry  (ar_start1_entry),
    .wd_valid         (wd_valid),
    .wd_ready         (wd_ready),
    .wd_entry         (wd_entry),
    .ar_cancel_reg    (ar_cancel_reg),
    .ar_entry_reg     (ar_entry_reg),
    .walk_free_reg    (walk_free_reg),
    .rb_valid         (rb_valid),
    .rb_ready         (rb_ready),
    .rb_index         (rb_index),
    .rb_last          (rb_last),
    .pb_valid         (pb_valid),
    .pb_ready         (pb_ready),
    .pb_slot          (pb_slot),
    .pb_gen           (pb_gen),
    .pb_beat          (pb_beat),
    .pb_data          (pb_data),
    .pb_weight        (pb_weight),
    .pb_mode          (pb_mode),
    .pb_fmt           (pb_fmt),
    .pb_frac          (pb_frac),
    .pb_qhdr          (pb_qhdr),
    .pb_cause         (pb_cause),
    .pb_last          (pb_last),
    .alloc            (alloc),
    .append           (append),
    .target           (target),
    .free_entry       (free_entry),
    .s2_slot          (s2_slot),
    .ar_queue_ready   (ar_queue_ready),
    .ar_issue         (ar_issue),
    .ar_queue_entry   (ar_queue_entry),
    .free_entry_valid (free_entry_valid),
    .free_entry_count (free_entry_count),
    .free_entry_push  (free_entry_push),
    .free_node_valid  (free_node_valid),
    .free_node_count  (free_node_count),
    .node_free_valid  (node_free_valid),
    .expire_valid     (expire_valid),
    .expire_entry     (expire_entry),
    .timeout_count    (timeout_count),
    .timeout_valid    (timeout_valid),
    .timeout_pop      (timeout_pop),
    .timeout_entry    (timeout_entry),
    .entry_open       (entry_open),
    .entry_live       (entry_live),
    .entry_expired    (entry_expired),
    .entry_stale      (entry_stale),
    .entry_outstanding(entry_outstanding),
    .issued_reg       (issued_reg),
    .pending_reg      (pending_reg),
    .fill_reg         (fill_reg),
    .epoch_clear      (epoch_clear),
    .alloc_fill       (alloc_fill),
    .fb_valid         (fb_valid),
    .fb_entry         (fb_entry),
    .fb_beat          (fb_beat),
    .fb_err           (fb_err),
    .fb_last          (fb_last),
    .fb_fctx          (fb_fctx),
    .fx_valid         (fx_valid),
    .fx_entry         (fx_entry)
);

bind vd_mshr_cam vd_mshr_cam_sva #(
    .NUM_READS(NUM_READS),
    .INDEX_W  (INDEX_W)
) u_cam_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .abort       (abort),
    .s2_valid_reg(s2_valid_reg),
    .s2_match_reg(s2_match_reg),
    .req_valid   (req_valid),
    .req_pop     (req_pop),
    .alloc       (alloc),
    .append      (append),
    .target      (target),
    .hit_index   (hit_index)
);

bind vd_mshr_walk vd_mshr_walk_sva #(
    .NUM_READS(NUM_READS),
    .INDEX_W  (INDEX_W)
) u_walk_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .abort           (abort),
    .rb_entry        (rb_entry),
    .rb_beat         (rb_beat),
    .rb_header       (rb_data[`VD_QHDR_W-1:0]),
    .rb_err          (rb_err),
    .entry_live      (entry_live),
    .job_load        (job_load),
    .pb_valid        (pb_valid),
    .pb_qhdr         (pb_qhdr),
    .pb_cause        (pb_cause),
    .pb_ready        (pb_ready),
    .rb_valid        (rb_valid),
    .rb_ready        (rb_ready),
    .take_beat       (take_beat),
    .take_timeout    (take_timeout),
    .job_valid_reg   (job_valid_reg),
    .job_first_reg   (job_first_reg),
    .job_left_reg    (job_left_reg),
    .job_one_left_reg(job_one_left_reg),
    .job_issue       (job_issue),
    .read_valid_reg  (read_valid_reg),
    .out_ready       (out_ready)
);

bind vd_mshr_queue vd_mshr_queue_sva #(
    .COUNT  (COUNT),
    .COUNT_W(COUNT_W)
) u_queue_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .restart        (restart),
    .push           (push),
    .pop            (pop),
    .head_valid     (head_valid),
    .count          (count),
    .fetch_reg      (fetch_reg),
    .buffer_in_ready(buffer_in_ready)
);
