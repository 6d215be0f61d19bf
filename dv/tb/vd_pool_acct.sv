// Cycle accounting at the pooling unit's input, taken from the units' handshakes.
`include "vd_defines.vh"

module vd_pool_acct #(
    parameter int NUM_SLOTS = 64,
    parameter int NUM_READS = 256
) (
    input logic       clk,
    input logic       rst_n,
    input logic       abort,
    input logic       fq_valid,
    input logic       fq_ready,
    input logic       fq_hdr,
    input logic       fq_job_last,
    input logic       hq_valid,
    input logic       hq_ready,
    input logic       rq_valid,
    input logic       rq_ready,
    input logic       mq_valid,
    input logic       mq_ready,
    input logic       cam_busy,
    input logic       cam_alloc,
    input logic       cam_append,
    input logic       cam_entry_ok,
    input logic       cam_node_ok,
    input logic       cam_ar_ok,
    input logic       walk_busy,
    input logic       rb_valid,
    input logic       rb_ready,
    input logic       wb_valid,
    input logic       wb_ready,
    input logic       hb_valid,
    input logic       hb_ready,
    input logic       hb_last,
    input logic       pb_valid,
    input logic       pb_ready,
    input logic [5:0] pb_slot,
    input logic       rt_valid,
    input logic       rt_ready,
    input logic       rt_free_valid,
    input logic       ar_valid,
    input logic       ar_ready,
    input logic       row_arvalid,
    input logic       row_arready,
    input logic       row_rvalid,
    input logic       row_rready,
    input logic       row_rlast,
    input logic [8:0] free_entries,
    input logic [9:0] free_nodes
);

  // CAUSES
  // Every window cycle falls in exactly one class, tried in this order.
  typedef enum int {
    C_TAKEN,
    C_POOL_FULL,
    C_ARB_HOLD,
    C_WALKER,
    C_CACHE,
    C_R_WAIT,
    C_CAM_ENTRIES,
    C_CAM_NODES,
    C_CAM_AR,
    C_CAM_OTHER,
    C_AR_STALL,
    C_CACHE_INPUT,
    C_HASH_FULL,
    C_SLOTS_FULL,
    C_SEQ_OTHER,
    C_FETCH,
    C_LATENCY,
    C_COUNT
  } cause_e;

  string names[C_COUNT] = '{
      "beat taken",
      "pool not ready (readout or return FIFO)",
      "beat arbiter holds no offer",
      "walker between beats or on a timeout walk",
      "cache lookup or hit queue, no hit beat out",
      "row beat at the walker not taken",
      "miss entries below the reserve",
      "fan-out nodes below the reserve",
      "AR queue full",
      "CAM stage 2 other",
      "row AR not accepted",
      "cache input held",
      "hash unit full",
      "all slots allocated",
      "sequencer other",
      "fetcher has no item",
      "reads in flight, none returned"
  };

  bit enabled;
  int first_job;
  int last_job;

  initial begin
    enabled = $test$plusargs("ACCT");
    if (!$value$plusargs("ACCT_FIRST_JOB=%d", first_job)) first_job = 1;
    if (!$value$plusargs("ACCT_LAST_JOB=%d", last_job)) last_job = 4;
  end

  // JOB OF EVERY SLOT
  int slot_job[64];
  int jobs_seen;
  int unsigned next_slot;
  bit aborted;

  // RUNNING TOTALS AND THE SNAPSHOT AT THE WINDOW'S LAST BEAT
  longint total[C_COUNT];
  longint snap[C_COUNT];
  longint cycle;
  longint window_start;
  longint window_last;
  longint row_beats;
  longint row_beats_snap;
  longint row_ars;
  longint row_ars_snap;
  longint lookups;
  longint lookups_snap;
  longint hits;
  longint hits_snap;
  longint merges;
  longint merges_snap;
  longint sum_slots;
  longint sum_slots_snap;
  longint sum_outstanding;
  longint sum_outstanding_snap;
  longint sum_entries;
  longint sum_entries_snap;
  longint sum_nodes;
  longint sum_nodes_snap;
  int slots_used;
  int outstanding;
  int in_cache;  // lookups that have neither left as a miss nor delivered their last hit beat

  wire pb_fire = pb_valid && pb_ready;
  wire hdr_fire = fq_valid && fq_ready && fq_hdr;

  function automatic cause_e classify();
    if (pb_fire) return C_TAKEN;
    if (pb_valid) return C_POOL_FULL;
    if (wb_valid || hb_valid) return C_ARB_HOLD;
    if (walk_busy || (rb_valid && !rb_ready)) return C_WALKER;
    if (in_cache > 0) return C_CACHE;
    if (rb_valid) return C_R_WAIT;
    if (cam_busy && !cam_alloc && !cam_append) begin
      if (!cam_node_ok) return C_CAM_NODES;
      if (!cam_entry_ok) return C_CAM_ENTRIES;
      if (!cam_ar_ok) return C_CAM_AR;
      return C_CAM_OTHER;
    end
    if (ar_valid && !ar_ready) return C_AR_STALL;
    if (rq_valid && !rq_ready) return C_CACHE_INPUT;
    if (hq_valid && !hq_ready) return C_HASH_FULL;
    if (fq_valid && fq_hdr && !fq_ready) return C_SLOTS_FULL;
    if (fq_valid && !fq_ready) return C_SEQ_OTHER;
    if (!fq_valid && outstanding == 0) return C_FETCH;
    return C_LATENCY;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_seen    <= 0;
      next_slot    <= 0;
      slots_used   <= 0;
      outstanding  <= 0;
      in_cache     <= 0;
      aborted      <= 1'b0;
      cycle        <= 0;
      window_start <= -1;
      window_last  <= -1;
      foreach (total[i]) total[i] <= 0;
    end else if (enabled) begin
      automatic cause_e cause = classify();
      cycle <= cycle + 1;
      if (abort) begin
        aborted   <= 1'b1;
        next_slot <= 0;
      end
      if (hdr_fire) begin
        slot_job[next_slot] <= jobs_seen;
        next_slot <= (next_slot + 1) % NUM_SLOTS;
        if (fq_job_last) jobs_seen <= jobs_seen + 1;
      end
      slots_used <= slots_used + (hdr_fire ? 1 : 0) - (rt_free_valid ? 1 : 0);
      outstanding <= outstanding + ((row_arvalid && row_arready) ? 1 : 0) -
          ((row_rvalid && row_rready && row_rlast) ? 1 : 0);
      in_cache <= in_cache + ((rq_valid && rq_ready) ? 1 : 0) - ((mq_valid && mq_ready) ? 1 : 0) -
          ((hb_valid && hb_ready && hb_last) ? 1 : 0);

      if (window_start >= 0) begin
        total[cause] <= total[cause] + 1;
        row_beats <= row_beats + ((row_rvalid && row_rready) ? 1 : 0);
        row_ars <= row_ars + ((row_arvalid && row_arready) ? 1 : 0);
        lookups <= lookups + ((rq_valid && rq_ready) ? 1 : 0);
        hits <= hits + ((hb_valid && hb_ready && hb_last) ? 1 : 0);
        merges <= merges + (cam_append ? 1 : 0);
        sum_slots <= sum_slots + slots_used;
        sum_outstanding <= sum_outstanding + outstanding;
        sum_entries <= sum_entries + (NUM_READS - free_entries);
        sum_nodes <= sum_nodes + (2 * NUM_READS - free_nodes);
      end

      // The window runs from the first to the last beat taken for a bag of the chosen jobs.
      if (pb_fire && !aborted && slot_job[pb_slot] >= first_job && slot_job[pb_slot] <= last_job)
      begin
        if (window_start < 0) begin
          window_start <= cycle;
          foreach (total[i]) total[i] <= (i == C_TAKEN) ? 1 : 0;
          row_beats <= (row_rvalid && row_rready) ? 1 : 0;
          row_ars <= 0;
          lookups <= 0;
          hits <= 0;
          merges <= 0;
          sum_slots <= 0;
          sum_outstanding <= 0;
          sum_entries <= 0;
          sum_nodes <= 0;
        end else begin
          foreach (snap[i]) snap[i] <= total[i] + ((i == cause) ? 1 : 0);
          row_beats_snap <= row_beats + ((row_rvalid && row_rready) ? 1 : 0);
          row_ars_snap <= row_ars;
          lookups_snap <= lookups;
          hits_snap <= hits;
          merges_snap <= merges;
          sum_slots_snap <= sum_slots;
          sum_outstanding_snap <= sum_outstanding;
          sum_entries_snap <= sum_entries;
          sum_nodes_snap <= sum_nodes;
        end
        window_last <= cycle;
      end
    end
  end

  final begin
    if (enabled) begin
      longint span;
      longint sum;
      if (window_start < 0 || window_last <= window_start || aborted) begin
        $error("vd_pool_acct: no measurement window (jobs %0d to %0d, %0d jobs seen%s)", first_job,
               last_job, jobs_seen, aborted ? ", aborted" : "");
      end else begin
        span = window_last - window_start + 1;
        sum  = 0;
        foreach (snap[i]) sum += snap[i];
        $display("ACCT window cycles %0d, jobs %0d to %0d, %0d cycles a job", span, first_job,
                 last_job, span / (last_job - first_job + 1));
        foreach (snap[i]) begin
          $display("ACCT %-45s %8d  %5.1f%%", names[i], snap[i], 100.0 * snap[i] / span);
        end
        $display("ACCT row port busy %.1f%%, row reads %0d, lookups %0d, hits %0d, merges %0d",
                 100.0 * row_beats_snap / span, row_ars_snap, lookups_snap, hits_snap, merges_snap);
        $display(
            "ACCT mean slots in use %.1f, reads outstanding %.1f, entries in use %.1f, nodes in use %.1f",
            real'(sum_slots_snap) / span, real'(sum_outstanding_snap) / span,
            real'(sum_entries_snap) / span, real'(sum_nodes_snap) / span);
        $display("MEASURE pool_busy %.4f", real'(snap[C_TAKEN]) / span);
        $display("MEASURE row_port_busy %.4f", real'(row_beats_snap) / span);
        $display("MEASURE job_cycles %0d", span / (last_job - first_job + 1));
        if (sum != span) $error("vd_pool_acct: %0d cycles classified of %0d", sum, span);
      end
    end
  end

endmodule

bind vd_top vd_pool_acct #(
    .NUM_SLOTS(NUM_SLOTS),
    .NUM_READS(NUM_READS)
) u_pool_acct (
    .clk          (clk),
    .rst_n        (rst_n),
    .abort        (abort),
    .fq_valid     (fq_valid),
    .fq_ready     (fq_ready),
    .fq_hdr       (fq_hdr),
    .fq_job_last  (fq_job_last),
    .hq_valid     (hq_valid),
    .hq_ready     (hq_ready),
    .rq_valid     (rq_valid),
    .rq_ready     (rq_ready),
    .mq_valid     (mq_valid),
    .mq_ready     (mq_ready),
    .cam_busy     (u_mshr.cam_busy),
    .cam_alloc    (u_mshr.alloc),
    .cam_append   (u_mshr.append),
    .cam_entry_ok (u_mshr.u_cam.entry_ok),
    .cam_node_ok  (u_mshr.u_cam.node_ok),
    .cam_ar_ok    (u_mshr.u_cam.ar_queue_ready),
    .walk_busy    (u_mshr.u_walk.job_valid_reg || u_mshr.u_walk.read_valid_reg),
    .rb_valid     (rb_valid),
    .rb_ready     (rb_ready),
    .wb_valid     (wb_valid),
    .wb_ready     (wb_ready),
    .hb_valid     (hb_valid),
    .hb_ready     (hb_ready),
    .hb_last      (hb_last),
    .pb_valid     (pb_valid),
    .pb_ready     (pb_ready),
    .pb_slot      (pb_slot),
    .rt_valid     (rt_valid),
    .rt_ready     (rt_ready),
    .rt_free_valid(rt_free_valid),
    .ar_valid     (ar_valid),
    .ar_ready     (ar_ready),
    .row_arvalid  (m_axi_row_arvalid),
    .row_arready  (m_axi_row_arready),
    .row_rvalid   (m_axi_row_rvalid),
    .row_rready   (m_axi_row_rready),
    .row_rlast    (m_axi_row_rlast),
    .free_entries (u_mshr.free_entry_count),
    .free_nodes   (u_mshr.free_node_count)
);
