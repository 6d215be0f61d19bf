`include "vd_defines.vh"

module vd_mshr_formal #(
    parameter NUM_READS  = 4,
    parameter REQUESTERS = 4,
    parameter ROW_BEATS  = 2
) (
    input wire clk,
    input wire rst_n,
    input wire abort,

    input wire                   rq_valid,
    input wire [ `VD_SLOT_W-1:0] rq_slot,
    input wire                   rq_row_pick,
    input wire                   rq_fill,
    input wire                   rq_epoch,
    input wire                   ar_ready,
    input wire                   rb_valid,
    input wire [`VD_ENTRY_W-1:0] rb_entry,
    input wire                   rb_err,
    input wire                   pb_ready,
    input wire                   oldest_valid,
    input wire [ `VD_SLOT_W-1:0] oldest_slot,
    input wire [            2:0] wdog_pick
);

  localparam [`VD_BEATS_W-1:0] BEATS = ROW_BEATS;
  localparam [`VD_BEAT_W-1:0] LAST_BEAT = ROW_BEATS - 1;
  localparam ROW_BYTES = 64 * ROW_BEATS;

  // REQUEST FIELDS
  // Two rows of one table, so merges, closes and reuse of entries all meet.
  wire [    `VD_ROW_W-1:0] rq_row = {{(`VD_ROW_W - 1) {1'b0}}, rq_row_pick};
  wire [   `VD_ADDR_W-1:0] rq_addr = ROW_BYTES * rq_row;
  reg  [    `VD_GEN_W-1:0] rq_gen;
  wire [    `VD_WGT_W-1:0] rq_weight = {2'b00, rq_slot};
  wire [   `VD_MODE_W-1:0] rq_mode = `VD_MODE_SUM;
  wire [             31:0] cfg_wdog_cycles = {29'd0, wdog_pick};

  // DESIGN
  wire                     idle;
  wire                     init_done;
  wire                     rq_ready;
  wire                     ar_valid;
  wire [  `VD_ENTRY_W-1:0] ar_entry;
  wire [   `VD_ADDR_W-1:0] ar_addr;
  wire [  `VD_BEATS_W-1:0] ar_beats;
  wire                     rb_ready;
  wire [   `VD_BEAT_W-1:0] rb_beat;
  wire [`VD_ROWDATA_W-1:0] rb_data;
  wire                     rb_last;
  wire                     row_hold;
  wire                     pb_valid;
  wire [   `VD_SLOT_W-1:0] pb_slot;
  wire [    `VD_GEN_W-1:0] pb_gen;
  wire [   `VD_BEAT_W-1:0] pb_beat;
  wire [`VD_ROWDATA_W-1:0] pb_data;
  wire [    `VD_WGT_W-1:0] pb_weight;
  wire [   `VD_MODE_W-1:0] pb_mode;
  wire [  `VD_CAUSE_W-1:0] pb_cause;
  wire                     pb_last;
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
      .mq_beats       (BEATS),
      .mq_weight      (rq_weight),
      .mq_mode        (rq_mode),
      .mq_fill        (rq_fill),
      .mq_fctx        ({`VD_FCTX_W{1'b0}}),
      .mq_epoch       (rq_epoch),
      .ar_valid       (ar_valid),
      .ar_ready       (ar_ready),
      .ar_entry       (ar_entry),
      .ar_addr        (ar_addr),
      .ar_beats       (ar_beats),
      .ar_start       (ar_valid && ar_ready),
      .ar_start_entry (ar_entry),
      .rb_valid       (rb_valid),
      .rb_ready       (rb_ready),
      .rb_entry       (rb_entry),
      .rb_beat        (rb_beat),
      .rb_data        (rb_data),
      .rb_err         (rb_err),
      .rb_last        (rb_last),
      .row_hold       (row_hold),
      .rb_load        (1'b0),
      .rb_load_entry  ({`VD_ENTRY_W{1'b0}}),
      .pb_valid       (pb_valid),
      .pb_ready       (pb_ready),
      .pb_slot        (pb_slot),
      .pb_gen         (pb_gen),
      .pb_beat        (pb_beat),
      .pb_data        (pb_data),
      .pb_weight      (pb_weight),
      .pb_mode        (pb_mode),
      .pb_cause       (pb_cause),
      .pb_last        (pb_last),
      .fb_valid       (),
      .fb_entry       (),
      .fb_beat        (),
      .fb_data        (),
      .fb_err         (),
      .fb_last        (),
      .fb_fctx        (),
      .fx_valid       (),
      .fx_entry       (),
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
  // Each issued read returns its beats in order under its own ID, interleaved with other IDs.
  reg [NUM_READS-1:0] read_busy;
  reg read_row[NUM_READS];
  reg [`VD_BEAT_W-1:0] read_next[NUM_READS];
  wire [`VD_ENTRY_W-1:0] entry_limit = NUM_READS;
  wire rb_entry_ok = rb_entry < entry_limit;
  wire [$clog2(NUM_READS)-1:0] rb_index = rb_entry[$clog2(NUM_READS)-1:0];

  assign rb_beat  = read_next[rb_index];
  assign rb_last  = (read_next[rb_index] == LAST_BEAT);
  assign rb_data  = {{(`VD_ROWDATA_W - 1 - `VD_BEAT_W) {1'b0}}, read_row[rb_index], rb_beat};
  assign row_hold = rb_valid && !rb_ready;

  wire ar_taken = ar_valid && ar_ready;
  wire rb_taken = rb_valid && rb_ready;
  wire [$clog2(NUM_READS)-1:0] ar_index = ar_entry[$clog2(NUM_READS)-1:0];

  integer e;
  always @(posedge clk) begin
    if (!rst_n) begin
      read_busy <= {NUM_READS{1'b0}};
      for (e = 0; e < NUM_READS; e = e + 1) begin
        read_next[e] <= {`VD_BEAT_W{1'b0}};
        read_row[e]  <= 1'b0;
      end
    end else begin
      if (rb_taken) begin
        read_next[rb_index] <= rb_last ? {`VD_BEAT_W{1'b0}} : rb_beat + 1'b1;
        if (rb_last) begin
          read_busy[rb_index] <= 1'b0;
        end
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

  // ENVIRONMENT
  reg rq_hold;
  reg rb_hold;
  reg [`VD_SLOT_W-1:0] rq_slot_last;
  reg rq_row_last;
  reg [`VD_ENTRY_W-1:0] rb_entry_last;
  reg rb_err_last;
  reg [2:0] wdog_first;
  reg wdog_set = 1'b0;

  always @(posedge clk) begin
    rq_hold       <= rst_n && !abort && rq_valid && !rq_ready;
    rb_hold       <= rst_n && rb_valid && !rb_ready;
    rq_slot_last  <= rq_slot;
    rq_row_last   <= rq_row_pick;
    rb_entry_last <= rb_entry;
    rb_err_last   <= rb_err;
    if (!wdog_set) begin
      wdog_first <= wdog_pick;
      wdog_set   <= 1'b1;
    end
  end

  always @* begin
    assume (rq_slot < REQUESTERS);
    assume (!abort || (aborts < 3'd4));
    assume (!wdog_set || (wdog_pick == wdog_first));
    if (rq_valid) begin
      assume (!waiting[rq_who] || !rst_n);
    end
    if (rq_hold) begin
      assume (rq_valid && (rq_slot == rq_slot_last) && (rq_row_pick == rq_row_last));
    end
    if (rb_valid) begin
      assume (rb_entry_ok && read_busy[rb_index]);
    end
    if (rb_hold) begin
      assume (rb_valid && (rb_entry == rb_entry_last) && (rb_err == rb_err_last));
    end
  end

  // PROPERTIES
  // Data reaches only the requester that asked for the row, beat by beat in order, and a
  // requester's last record comes after exactly every beat of its row or as its only flag.
  always @(posedge clk) begin
    if (checking && !abort && pb_taken && pb_current) begin
      assert (waiting[pb_who]);
      assert (pb_slot < REQUESTERS);
      if (pb_cause == {`VD_CAUSE_W{1'b0}}) begin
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

  // Reads go out only for a row that a requester is waiting for.
  always @(posedge clk) begin
    if (checking && ar_taken) begin
      assert (ar_beats == BEATS);
      assert (ar_entry < entry_limit);
      assert (!read_busy[ar_index]);
    end
  end

endmodule
