// Cycle accounting at the pooling unit's input, taken from the units' handshakes.
`include "vd_defines.vh"

module vd_pool_acct #(
    parameter int NUM_SLOTS = 64,
    parameter int NUM_READS = 256
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  abort,
    input logic                  fq_valid,
    input logic                  fq_ready,
    input logic                  fq_hdr,
    input logic                  fq_job_last,
    input logic                  hq_valid,
    input logic                  hq_ready,
    input logic                  rq_valid,
    input logic                  rq_ready,
    input logic                  mq_valid,
    input logic                  mq_ready,
    input logic                  cam_busy,
    input logic                  cam_alloc,
    input logic                  cam_append,
    input logic                  cam_entry_ok,
    input logic                  cam_node_ok,
    input logic                  cam_ar_ok,
    input logic                  walk_busy,
    input logic                  rb_valid,
    input logic                  rb_ready,
    input logic                  wb_valid,
    input logic                  wb_ready,
    input logic                  hb_valid,
    input logic                  hb_ready,
    input logic                  hb_last,
    input logic                  pb_valid,
    input logic                  pb_ready,
    input logic [`VD_SLOT_W-1:0] pb_slot,
    input logic                  rt_valid,
    input logic                  rt_ready,
    input logic                  rt_free_valid,
    input logic                  ar_valid,
    input logic                  ar_ready,
    input logic                  row_arvalid,
    input logic                  row_arready,
    input logic                  row_rvalid,
    input logic                  row_rready,
    input logic                  row_rlast,
    input logic [           8:0] free_entries,
    input logic [           9:0] free_nodes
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

  // Jobs are taken in groups of group_jobs, and each group has its own window. With
  // +ACCT_CHECK every group after the first must keep the pool busy in at least
  // ACCT_MIN_BUSY per mille of its cycles and take at most ACCT_MAX_RATIO per mille of the first
  // group's cycles a job.
  localparam int MAX_GROUPS = 4;

  bit enabled;
  bit check;
  int first_job;
  int last_job;
  int group_jobs;
  int min_busy;
  int max_ratio;
  int group;
  int groups_done = 0;
  longint group_span[MAX_GROUPS];
  longint group_taken[MAX_GROUPS];
  string group_text[MAX_GROUPS];

  initial begin
    enabled = $test$plusargs("ACCT");
    check   = $test$plusargs("ACCT_CHECK");
    if (!$value$plusargs("ACCT_FIRST_JOB=%d", first_job)) first_job = 1;
    if (!$value$plusargs("ACCT_LAST_JOB=%d", last_job)) last_job = 4;
    if (!$value$plusargs("ACCT_GROUP=%d", group_jobs)) group_jobs = 1 << 30;
    if (!$value$plusargs("ACCT_MIN_BUSY=%d", min_busy)) min_busy = 880;
    if (!$value$plusargs("ACCT_MAX_RATIO=%d", max_ratio)) max_ratio = 1030;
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

  function automatic bit in_window(int job);
    return job % group_jobs >= first_job && job % group_jobs <= last_job;
  endfunction

  // Report of the window that has just ended, kept until the end of the run
  function automatic void close_group();
    longint span;
    string  text;
    longint sum = 0;
    if (groups_done >= MAX_GROUPS) return;
    span = window_last - window_start + 1;
    foreach (snap[i]) sum += snap[i];
    if (sum != span) $error("vd_pool_acct: %0d cycles classified of %0d", sum, span);
    text = $sformatf(
        "ACCT group %0d: window cycles %0d, jobs %0d to %0d, %0d cycles a job\n",
        group,
        span,
        group * group_jobs + first_job,
        group * group_jobs + last_job,
        span / (last_job - first_job + 1)
    );
    foreach (snap[i]) begin
      text = {
        text, $sformatf("ACCT %-45s %8d  %5.1f%%\n", names[i], snap[i], 100.0 * snap[i] / span)
      };
    end
    text = {
      text,
      $sformatf(
          "ACCT row port busy %.1f%%, row reads %0d, lookups %0d, hits %0d, merges %0d\n",
          100.0 * row_beats_snap / span,
          row_ars_snap,
          lookups_snap,
          hits_snap,
          merges_snap
      )
    };
    text = {
      text,
      $sformatf(
          "ACCT mean slots in use %.1f, reads outstanding %.1f, entries in use %.1f, nodes in use %.1f\n",
          real'(sum_slots_snap) / span,
          real'(sum_outstanding_snap) / span,
          real'(sum_entries_snap) / span,
          real'(sum_nodes_snap) / span
      )
    };
    text = {
      text,
      $sformatf(
          "MEASURE pool_busy_g%0d %.4f\nMEASURE row_port_busy_g%0d %.4f\nMEASURE job_cycles_g%0d %0d",
          group,
          real'(snap[C_TAKEN]) / span,
          group,
          real'(row_beats_snap) / span,
          group,
          span / (last_job - first_job + 1)
      )
    };
    group_span[groups_done] = span;
    group_taken[groups_done] = snap[C_TAKEN];
    group_text[groups_done] = text;
    groups_done++;
  endfunction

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

  always @(posedge clk) begin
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

      // A window runs from the first to the last beat taken for a bag of its group's jobs.
      if (pb_fire && !aborted && in_window(slot_job[pb_slot])) begin
        if (window_start < 0 || slot_job[pb_slot] / group_jobs != group) begin
          if (window_start >= 0) close_group();
          group <= slot_job[pb_slot] / group_jobs;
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
      if (window_start >= 0 && window_last > window_start) close_group();
      if (groups_done == 0 || aborted) begin
        $error("vd_pool_acct: no measurement window (%0d jobs seen%s)", jobs_seen,
               aborted ? ", aborted" : "");
      end
      for (int g = 0; g < groups_done; g++) begin
        $display("%s", group_text[g]);
        if (check && g > 0) begin
          if (group_taken[g] * 1000 < longint'(min_busy) * group_span[g])
            $error(
                "vd_pool_acct: group %0d pool busy %.4f, below %.3f",
                g,
                real'(group_taken[g]) / group_span[g],
                min_busy / 1000.0
            );
          if (group_span[g] * 1000 > longint'(max_ratio) * group_span[0])
            $error(
                "vd_pool_acct: group %0d took %.4f of group 0's cycles, above %.3f",
                g,
                real'(group_span[g]) / group_span[0],
                max_ratio / 1000.0
            );
        end
      end
      if (check && groups_done < 2) $error("vd_pool_acct: %0d windows, two needed", groups_done);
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
    .row_arvalid  (m_axi_row0_arvalid),
    .row_arready  (m_axi_row0_arready),
    .row_rvalid   (m_axi_row0_rvalid),
    .row_rready   (m_axi_row0_rready),
    .row_rlast    (m_axi_row0_rlast),
    .free_entries (u_mshr.free_entry_count),
    .free_nodes   (u_mshr.free_node_count)
);
