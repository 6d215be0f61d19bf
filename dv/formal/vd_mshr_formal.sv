// Formal harness of the miss tracker with free requesters and a modelled row memory.
`include "vd_defines.vh"

module vd_mshr_formal #(
    parameter NUM_READS   = 4,
    parameter REQUESTERS  = 4,
    parameter ROW_BEATS   = 2,
    parameter WDOG_CYCLES = 8,  // one watchdog step a cycle, the shortest the tracker allows
    parameter ABORTS      = 4,
    parameter WDOG_FOCUS  = 0   // no error beats, reserve or output stalls, for the deeper run
) (
    input wire clk,
    input wire rst_n,
    input wire abort,

    input wire                   rq_valid,
    input wire [ `VD_SLOT_W-1:0] rq_slot,
    input wire                   rq_row_pick,
    input wire                   rq_fill,
    input wire                   rq_epoch,
    input wire [            1:0] rq_fctx_pick,
    input wire                   ar_ready,
    input wire                   start0_valid,
    input wire [`VD_ENTRY_W-1:0] start0_entry,
    input wire                   start1_valid,
    input wire [`VD_ENTRY_W-1:0] start1_entry,
    input wire                   wd_valid,
    input wire [`VD_ENTRY_W-1:0] wd_entry,
    input wire                   beat_load,
    input wire [`VD_ENTRY_W-1:0] beat_load_entry,
    input wire                   beat_load_err,
    input wire                   pb_ready,
    input wire                   oldest_valid,
    input wire [ `VD_SLOT_W-1:0] oldest_slot,
    input wire                   wdog_on
);

  localparam [`VD_BEATS_W-1:0] BEATS = ROW_BEATS;
  localparam [`VD_BEAT_W-1:0] LAST_BEAT = ROW_BEATS - 1;
  localparam ROW_BYTES = 64 * ROW_BEATS;

  // REQUEST FIELDS
  // Two rows of one table, so merges, closes and reuse of entries all meet. Row 1 is placed on
  // port 1.
  wire [    `VD_ROW_W-1:0] rq_row = {{(`VD_ROW_W - 1) {1'b0}}, rq_row_pick};
  wire [   `VD_ADDR_W-1:0] rq_addr = ROW_BYTES * rq_row;
  wire                     rq_port = rq_row_pick;
  reg  [    `VD_GEN_W-1:0] rq_gen;
  wire [    `VD_WGT_W-1:0] rq_weight = {2'b00, rq_slot};
  wire [   `VD_MODE_W-1:0] rq_mode = `VD_MODE_SUM;
  wire [             31:0] cfg_wdog_cycles = wdog_on ? WDOG_CYCLES : 32'd0;
  wire [   `VD_FCTX_W-1:0] rq_fctx = {{(`VD_FCTX_W - 2) {1'b0}}, rq_fctx_pick};

  // Each row stands for a table of its own format and F.
  wire [    `VD_FMT_W-1:0] rq_fmt = {rq_row_pick, 1'b1};
  wire [   `VD_FRAC_W-1:0] rq_frac = {rq_row_pick, 4'd9};

  // DESIGN
  wire                     idle;
  wire                     init_done;
  wire                     rq_ready;
  wire                     ar_valid;
  wire [  `VD_ENTRY_W-1:0] ar_entry;
  wire [   `VD_ADDR_W-1:0] ar_addr;
  wire [  `VD_BEATS_W-1:0] ar_beats;
  wire                     ar_port;
  wire                     wd_ready;
  wire                     rb_load;
  wire                     rb_valid;
  wire [  `VD_ENTRY_W-1:0] rb_entry;
  wire                     rb_err;
  wire                     rb_ready;
  wire [   `VD_BEAT_W-1:0] rb_beat;
  wire [`VD_ROWDATA_W-1:0] rb_data;
  wire                     rb_last;
  wire                     row_pause;
  wire                     pb_valid;
  wire [   `VD_SLOT_W-1:0] pb_slot;
  wire [    `VD_GEN_W-1:0] pb_gen;
  wire [   `VD_BEAT_W-1:0] pb_beat;
  wire [`VD_ROWDATA_W-1:0] pb_data;
  wire [    `VD_WGT_W-1:0] pb_weight;
  wire [   `VD_MODE_W-1:0] pb_mode;
  wire [    `VD_FMT_W-1:0] pb_fmt;
  wire [   `VD_FRAC_W-1:0] pb_frac;
  wire [   `VD_QHDR_W-1:0] pb_qhdr;
  wire [  `VD_CAUSE_W-1:0] pb_cause;
  wire                     pb_last;
  wire                     fb_valid;
  wire [  `VD_ENTRY_W-1:0] fb_entry;
  wire [   `VD_BEAT_W-1:0] fb_beat;
  wire [`VD_ROWDATA_W-1:0] fb_data;
  wire                     fb_err;
  wire                     fb_last;
  wire [   `VD_FCTX_W-1:0] fb_fctx;
  wire                     fx_valid;
  wire [  `VD_ENTRY_W-1:0] fx_entry;
  wire                     evt_merge;
  wire                     evt_expire;

  vd_mshr #(
      .NUM_READS(NUM_READS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (abort),
      .idle           (idle),
      .init_done      (init_done),
      .cfg_wdog_cycles(cfg_wdog_cycles),
      .oldest_valid   (oldest_valid),
      .oldest_slot    (oldest_slot),
      .mq_valid       (rq_valid),
      .mq_ready       (rq_ready),
      .mq_slot        (rq_slot),
      .mq_gen         (rq_gen),
      .mq_bank        (1'b0),
      .mq_table       ({`VD_TBL_W{1'b0}}),
      .mq_row         (rq_row),
      .mq_addr        (rq_addr),
      .mq_port        (rq_port),
      .mq_beats       (BEATS),
      .mq_weight      (rq_weight),
      .mq_mode        (rq_mode),
      .mq_fmt         (rq_fmt),
      .mq_frac        (rq_frac),
      .mq_fill        (rq_fill),
      .mq_fctx        (rq_fctx),
      .mq_epoch       (rq_epoch),
      .ar_valid       (ar_valid),
      .ar_ready       (ar_ready),
      .ar_entry       (ar_entry),
      .ar_addr        (ar_addr),
      .ar_beats       (ar_beats),
      .ar_port        (ar_port),
      .ar_start0      (start0_valid),
      .ar_start0_entry(start0_entry),
      .ar_start1      (start1_valid),
      .ar_start1_entry(start1_entry),
      .wd_valid       (wd_valid),
      .wd_ready       (wd_ready),
      .wd_entry       (wd_entry),
      .rb_valid       (rb_valid),
      .rb_ready       (rb_ready),
      .rb_entry       (rb_entry),
      .rb_beat        (rb_beat),
      .rb_data        (rb_data),
      .rb_err         (rb_err),
      .rb_last        (rb_last),
      .row_pause      (row_pause),
      .rb_load        (rb_load),
      .rb_load_entry  (beat_load_entry),
      .pb_valid       (pb_valid),
      .pb_ready       (pb_ready),
      .pb_slot        (pb_slot),
      .pb_gen         (pb_gen),
      .pb_beat        (pb_beat),
      .pb_data        (pb_data),
      .pb_weight      (pb_weight),
      .pb_mode        (pb_mode),
      .pb_fmt         (pb_fmt),
      .pb_frac        (pb_frac),
      .pb_qhdr        (pb_qhdr),
      .pb_cause       (pb_cause),
      .pb_last        (pb_last),
      .fb_valid       (fb_valid),
      .fb_entry       (fb_entry),
      .fb_beat        (fb_beat),
      .fb_data        (fb_data),
      .fb_err         (fb_err),
      .fb_last        (fb_last),
      .fb_fctx        (fb_fctx),
      .fx_valid       (fx_valid),
      .fx_entry       (fx_entry),
      .evt_merge      (evt_merge),
      .evt_expire     (evt_expire)
  );

  // RESET
  reg reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end
  wire checking = reset_seen && rst_n;

  // GENERATION
  // Records of an older generation are dropped by the pool, so only current ones are checked.
  // The generation wraps after eight aborts, which the bound keeps out of reach.
  reg [2:0] aborts;
  always @(posedge clk) begin
    if (!rst_n) begin
      rq_gen <= {`VD_GEN_W{1'b0}};
      aborts <= 3'd0;
    end else if (abort) begin
      rq_gen <= rq_gen + 1'b1;
      aborts <= aborts + 1'b1;
    end
  end
  wire pb_current = (pb_gen == rq_gen);

  // MEMORY SIDE
  // A read taken from the AR register waits in its port's queue until its first burst starts
  // it, on either port and on both in one cycle. An abort lets the reads still waiting be
  // withdrawn one at a time. A started read loads its beats in order under its own ID,
  // interleaved with other IDs, into a beat register that holds its beat until the walker
  // takes it.
  reg [NUM_READS-1:0] read_busy;  // beats still to load
  reg [NUM_READS-1:0] read_started;
  reg [NUM_READS-1:0] read_port;
  reg [NUM_READS-1:0] withdrawable;  // waiting at the last abort and not started since
  reg read_row[NUM_READS];
  reg [`VD_BEAT_W-1:0] read_next[NUM_READS];
  reg beat_valid;
  reg [`VD_ENTRY_W-1:0] beat_entry;
  reg [`VD_BEAT_W-1:0] beat_number;
  reg beat_row;
  reg beat_err;
  wire [`VD_ENTRY_W-1:0] entry_limit = NUM_READS;
  wire [$clog2(NUM_READS)-1:0] load_index = beat_load_entry[$clog2(NUM_READS)-1:0];
  wire [$clog2(NUM_READS)-1:0] rb_index = rb_entry[$clog2(NUM_READS)-1:0];
  wire beat_free = !beat_valid || rb_ready;
  assign rb_load = beat_load && beat_free;

  assign rb_valid = beat_valid;
  assign rb_entry = beat_entry;
  assign rb_err = beat_err;
  assign rb_beat = beat_number;
  assign rb_last = (beat_number == LAST_BEAT);
  assign rb_data = {{(`VD_ROWDATA_W - 1 - `VD_BEAT_W) {1'b0}}, beat_row, beat_number};
  assign row_pause = rb_valid && !rb_ready;

  wire ar_taken = ar_valid && ar_ready;
  wire rb_taken = rb_valid && rb_ready;
  wire wd_taken = wd_valid && wd_ready;
  wire [$clog2(NUM_READS)-1:0] ar_index = ar_entry[$clog2(NUM_READS)-1:0];
  wire [$clog2(NUM_READS)-1:0] start0_index = start0_entry[$clog2(NUM_READS)-1:0];
  wire [$clog2(NUM_READS)-1:0] start1_index = start1_entry[$clog2(NUM_READS)-1:0];
  wire [$clog2(NUM_READS)-1:0] wd_index = wd_entry[$clog2(NUM_READS)-1:0];
  wire load_last = (read_next[load_index] == LAST_BEAT);

  // A start may come in the cycle its read is taken, which keeps the watchdog runs as short as
  // they were with the read master left out.
  wire start0_waits = read_busy[start0_index] && !read_started[start0_index] &&
      !read_port[start0_index];
  wire start0_now = ar_taken && (ar_index == start0_index) && !ar_port;
  wire start1_waits = read_busy[start1_index] && !read_started[start1_index] &&
      read_port[start1_index];
  wire start1_now = ar_taken && (ar_index == start1_index) && ar_port;

  integer e;
  always @(posedge clk) begin
    if (!rst_n) begin
      read_started <= {NUM_READS{1'b0}};
      withdrawable <= {NUM_READS{1'b0}};
    end else begin
      if (abort) begin
        withdrawable <= read_busy & ~read_started;
      end
      if (ar_taken) begin
        read_started[ar_index] <= 1'b0;
        read_port[ar_index]    <= ar_port;
      end
      if (start0_valid) begin
        read_started[start0_index] <= 1'b1;
        withdrawable[start0_index] <= 1'b0;
      end
      if (start1_valid) begin
        read_started[start1_index] <= 1'b1;
        withdrawable[start1_index] <= 1'b0;
      end
      if (wd_taken) begin
        withdrawable[wd_index] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_busy  <= {NUM_READS{1'b0}};
      beat_valid <= 1'b0;
      for (e = 0; e < NUM_READS; e = e + 1) begin
        read_next[e] <= {`VD_BEAT_W{1'b0}};
        read_row[e]  <= 1'b0;
      end
    end else begin
      if (beat_free) begin
        beat_valid <= rb_load;
      end
      if (rb_load) begin
        beat_entry            <= beat_load_entry;
        beat_number           <= read_next[load_index];
        beat_row              <= read_row[load_index];
        beat_err              <= beat_load_err;
        read_next[load_index] <= load_last ? {`VD_BEAT_W{1'b0}} : read_next[load_index] + 1'b1;
        if (load_last) begin
          read_busy[load_index] <= 1'b0;
        end
      end
      if (wd_taken) begin
        read_busy[wd_index] <= 1'b0;
      end
      if (ar_taken) begin
        read_busy[ar_index] <= 1'b1;
        read_row[ar_index]  <= ar_addr[$clog2(ROW_BYTES)];
        read_next[ar_index] <= {`VD_BEAT_W{1'b0}};
      end
    end
  end

  // REQUESTERS
  // A requester holds one request until its last record, so a record names its request.
  reg [REQUESTERS-1:0] waiting;
  reg want_row[REQUESTERS];
  reg [`VD_BEAT_W-1:0] got_beats[REQUESTERS];
  wire rq_taken = rq_valid && rq_ready;
  wire pb_taken = pb_valid && pb_ready;
  wire pb_counted = pb_taken && pb_current;
  wire [$clog2(REQUESTERS)-1:0] pb_who = pb_slot[$clog2(REQUESTERS)-1:0];
  wire [$clog2(REQUESTERS)-1:0] rq_who = rq_slot[$clog2(REQUESTERS)-1:0];

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      waiting <= {REQUESTERS{1'b0}};
    end else begin
      if (pb_counted && pb_last) begin
        waiting[pb_who] <= 1'b0;
      end
      if (rq_taken) begin
        waiting[rq_who] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (pb_counted && (pb_cause == {`VD_CAUSE_W{1'b0}})) begin
      got_beats[pb_who] <= got_beats[pb_who] + 1'b1;
    end
    if (rq_taken) begin
      want_row[rq_who]  <= rq_row_pick;
      got_beats[rq_who] <= {`VD_BEAT_W{1'b0}};
    end
  end

  // FILL BOOK
  // Requests in the input buffer and stage 2, oldest first, are resolved one a cycle by an
  // allocation or an append. The book keeps each one's fill flag and context and whether an
  // epoch change came after it.
  localparam BOOK_DEPTH = 4;
  reg book_fill[BOOK_DEPTH];
  reg [1:0] book_fctx[BOOK_DEPTH];
  reg book_changed[BOOK_DEPTH];
  reg [2:0] book_count;
  reg epoch_now;
  reg [NUM_READS-1:0] fill_live;  // fill flag due, read neither stale nor expired
  reg [1:0] fill_fctx[NUM_READS];
  wire resolve = dut.alloc || dut.append;
  wire epoch_change = rq_taken && (rq_epoch != epoch_now);
  wire fill_due = book_fill[0] && !book_changed[0] && !epoch_change;
  wire [$clog2(NUM_READS)-1:0] alloc_index = dut.target;
  wire [$clog2(NUM_READS)-1:0] fx_index = fx_entry[$clog2(NUM_READS)-1:0];
  wire [2:0] book_kept = book_count - (resolve ? 3'd1 : 3'd0);
  integer b;

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_now <= 1'b0;
    end else if (rq_taken) begin
      epoch_now <= rq_epoch;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      book_count <= 3'd0;
    end else begin
      book_count <= book_kept + (rq_taken ? 3'd1 : 3'd0);
      for (b = 0; b < BOOK_DEPTH; b = b + 1) begin
        if (resolve && (b < BOOK_DEPTH - 1)) begin
          book_fill[b]    <= book_fill[b+1];
          book_fctx[b]    <= book_fctx[b+1];
          book_changed[b] <= book_changed[b+1] || epoch_change;
        end else begin
          book_changed[b] <= book_changed[b] || epoch_change;
        end
      end
      if (rq_taken) begin
        book_fill[book_kept[1:0]]    <= rq_fill;
        book_fctx[book_kept[1:0]]    <= rq_fctx_pick;
        book_changed[book_kept[1:0]] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort || epoch_change) begin
      fill_live <= {NUM_READS{1'b0}};
    end else begin
      if (rb_taken && rb_last) begin
        fill_live[rb_index] <= 1'b0;
      end
      if (fx_valid) begin
        fill_live[fx_index] <= 1'b0;
      end
      if (dut.alloc) begin
        fill_live[alloc_index] <= fill_due;
        fill_fctx[alloc_index] <= book_fctx[0];
      end
    end
  end

  // ENVIRONMENT
  reg rq_hold;
  reg [`VD_SLOT_W-1:0] rq_slot_last;
  reg rq_row_last;
  reg rq_fill_last;
  reg rq_epoch_last;
  reg [1:0] rq_fctx_last;
  reg wdog_first;
  reg wdog_set = 1'b0;
  reg wd_hold;
  reg [`VD_ENTRY_W-1:0] wd_entry_last;

  always @(posedge clk) begin
    rq_hold       <= rst_n && !abort && rq_valid && !rq_ready;
    rq_slot_last  <= rq_slot;
    rq_row_last   <= rq_row_pick;
    rq_fill_last  <= rq_fill;
    rq_epoch_last <= rq_epoch;
    rq_fctx_last  <= rq_fctx_pick;
    wd_hold       <= rst_n && !abort && wd_valid && !wd_ready;
    wd_entry_last <= wd_entry;
    if (!wdog_set) begin
      wdog_first <= wdog_on;
      wdog_set   <= 1'b1;
    end
  end

  always @* begin
    assume (rq_slot < REQUESTERS);
    assume (!abort || (aborts < ABORTS));
    assume (!wdog_set || (wdog_on == wdog_first));
    if (rq_valid) begin
      assume (!waiting[rq_who] || !rst_n);
    end
    if (rq_hold) begin
      assume (rq_valid && (rq_slot == rq_slot_last) && (rq_row_pick == rq_row_last));
      assume ((rq_fill == rq_fill_last) && (rq_epoch == rq_epoch_last));
      assume (rq_fctx_pick == rq_fctx_last);
    end
    if (beat_load) begin
      assume ((beat_load_entry < entry_limit) && read_busy[load_index] && read_started[load_index]);
    end
    if (start0_valid) begin
      assume ((start0_entry < entry_limit) && (start0_waits || start0_now));
    end
    if (start1_valid) begin
      assume ((start1_entry < entry_limit) && (start1_waits || start1_now));
    end
    if (wd_valid) begin
      assume ((wd_entry < entry_limit) && withdrawable[wd_index] && read_busy[wd_index]);
      assume (!(start0_valid && (start0_index == wd_index)));
      assume (!(start1_valid && (start1_index == wd_index)));
    end
    if (wd_hold) begin
      assume (wd_valid && (wd_entry == wd_entry_last));
    end
    if (WDOG_FOCUS != 0) begin
      assume (!beat_load_err && !oldest_valid && pb_ready);
    end
  end

  // PROPERTIES
  // Data reaches only the requester that asked for the row, beat by beat in order, and a
  // requester's last record comes after exactly every beat of its row or as its only flag.
  // Every record carries its request's format and F, and a data record its row's header,
  // which is the first beat's low word.
  wire [`VD_QHDR_W-1:0] want_qhdr = {
    {(`VD_QHDR_W - 1 - `VD_BEAT_W) {1'b0}}, want_row[pb_who], {`VD_BEAT_W{1'b0}}
  };

  always @(posedge clk) begin
    if (checking && !abort && pb_taken && pb_current) begin
      assert (waiting[pb_who]);
      assert (pb_slot < REQUESTERS);
      assert ((pb_fmt == {want_row[pb_who], 1'b1}) && (pb_frac == {want_row[pb_who], 4'd9}));
      if (pb_cause == {`VD_CAUSE_W{1'b0}}) begin
        assert (pb_qhdr == want_qhdr);
        assert (pb_data[`VD_BEAT_W] == want_row[pb_who]);
        assert (pb_beat == got_beats[pb_who]);
        assert (pb_data[`VD_BEAT_W-1:0] == pb_beat);
        assert (pb_last == (pb_beat == LAST_BEAT));
        assert (pb_weight == {2'b00, pb_slot});
      end else begin
        assert (pb_last);
      end
    end
  end

  // Nothing held means every request has had its last record. The idle flag is registered,
  // so a request taken in the cycle before is not yet part of it.
  reg rq_taken_last;
  always @(posedge clk) begin
    rq_taken_last <= rq_taken;
  end

  always @(posedge clk) begin
    if (checking && !abort && idle && !rq_taken_last) begin
      assert (waiting == {REQUESTERS{1'b0}});
    end
  end

  // The fill tap sends exactly the beats the walker takes for a live read whose allocating
  // request asked for a fill in the current epoch, with that request's context.
  always @(posedge clk) begin
    if (checking) begin
      assert (book_count <= 3'd3);
      if (resolve) begin
        assert (book_count != 3'd0);
      end
      assert (fb_valid == (rb_taken && !abort && fill_live[rb_index]));
      if (fb_valid) begin
        assert (fb_fctx == {{(`VD_FCTX_W - 2) {1'b0}}, fill_fctx[rb_index]});
        assert ((fb_entry == rb_entry) && (fb_beat == rb_beat) && (fb_last == rb_last));
        assert ((fb_err == rb_err) && (fb_data == rb_data));
      end
      assert (fx_valid == (evt_expire && fill_live[dut.expire_entry]));
      if (fx_valid) begin
        assert (fx_entry == {{(`VD_ENTRY_W - $clog2(NUM_READS)) {1'b0}}, dut.expire_entry});
      end
    end
  end

  // Reads go out only for a row that a requester is waiting for, each on its row's port. The
  // AR register is empty after an abort.
  reg abort_last;
  always @(posedge clk) begin
    abort_last <= abort;
  end

  always @(posedge clk) begin
    if (checking && abort_last) begin
      assert (!ar_valid);
    end
    if (checking && ar_taken) begin
      assert (ar_beats == BEATS);
      assert (ar_port == ar_addr[$clog2(ROW_BYTES)]);
      assert (ar_entry < entry_limit);
      assert (!read_busy[ar_index]);
      assert (!(beat_valid && (beat_entry == ar_entry)));
    end
  end

  // COVERS
  // The deeper run must reach each watchdog case, and the shallow one a return of a stale read.
  wire [$clog2(NUM_READS)-1:0] expire_index = dut.expire_entry;
  reg [NUM_READS-1:0] merged;  // a merge joined the entry since its allocation

  always @(posedge clk) begin
    if (!rst_n) begin
      merged <= {NUM_READS{1'b0}};
    end else begin
      if (dut.append) begin
        merged[alloc_index] <= 1'b1;
      end
      if (dut.alloc) begin
        merged[alloc_index] <= 1'b0;
      end
    end
  end

  generate
    if (WDOG_FOCUS != 0) begin : g_wdog_covers
      always @(posedge clk) begin
        if (checking) begin
          cover (evt_expire);
          cover (evt_expire && merged[expire_index]);
          cover (evt_merge && evt_expire && (alloc_index == expire_index));
        end
      end
    end else begin : g_stale_covers
      always @(posedge clk) begin
        if (checking) begin
          cover (rb_taken && dut.entry_stale[rb_index]);
          cover (wd_taken);
          cover (start0_valid && start1_valid);
          cover (dut.ar_cancel_reg);
        end
      end
    end
  endgenerate

endmodule
