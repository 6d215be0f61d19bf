// Miss tracker for row reads with merging, fan-out, watchdog and abort.
`include "vd_defines.vh"

module vd_mshr #(
    parameter NUM_READS = 256
) (
    input  wire        clk,
    input  wire        rst_n,
    // Port name shared by every unit of the top level
    /* verilator lint_off SYMRSVDWORD */
    input  wire        abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire        idle,
    output wire        init_done,
    input  wire [31:0] cfg_wdog_cycles,

    // Oldest bag
    input wire                  oldest_valid,
    input wire [`VD_SLOT_W-1:0] oldest_slot,

    // Row requests after the cache
    input  wire                   mq_valid,
    output wire                   mq_ready,
    input  wire [ `VD_SLOT_W-1:0] mq_slot,
    input  wire [  `VD_GEN_W-1:0] mq_gen,
    input  wire                   mq_bank,
    input  wire [  `VD_TBL_W-1:0] mq_table,
    input  wire [  `VD_ROW_W-1:0] mq_row,
    input  wire [ `VD_ADDR_W-1:0] mq_addr,
    input  wire                   mq_port,
    input  wire [`VD_BEATS_W-1:0] mq_beats,
    input  wire [  `VD_WGT_W-1:0] mq_weight,
    input  wire [ `VD_MODE_W-1:0] mq_mode,
    input  wire [  `VD_FMT_W-1:0] mq_fmt,
    input  wire [ `VD_FRAC_W-1:0] mq_frac,
    input  wire                   mq_fill,
    input  wire [ `VD_FCTX_W-1:0] mq_fctx,
    input  wire                   mq_epoch,

    // Row reads to the read master
    output wire                   ar_valid,
    input  wire                   ar_ready,
    output wire [`VD_ENTRY_W-1:0] ar_entry,
    output wire [ `VD_ADDR_W-1:0] ar_addr,
    output wire [`VD_BEATS_W-1:0] ar_beats,
    output wire                   ar_port,
    input  wire                   ar_start0,        // a row's first burst left port 0
    input  wire                   ar_start1,        // a row's first burst left port 1
    // Only the index bits of the started IDs are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`VD_ENTRY_W-1:0] ar_start0_entry,
    input  wire [`VD_ENTRY_W-1:0] ar_start1_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // Reads withdrawn from the read master's port queues at an abort
    input  wire                   wd_valid,
    output wire                   wd_ready,
    // Only the index bits of a withdrawn ID are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`VD_ENTRY_W-1:0] wd_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // Row beats from the read master
    input  wire                     rb_valid,
    output wire                     rb_ready,
    // IDs at or above NUM_READS are never issued, which leaves the top bits unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `VD_ENTRY_W-1:0] rb_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [   `VD_BEAT_W-1:0] rb_beat,
    input  wire [`VD_ROWDATA_W-1:0] rb_data,
    input  wire                     rb_err,
    input  wire                     rb_last,
    input  wire                     row_pause,     // watchdog holds its count
    input  wire                     rb_load,       // the read master's beat register loads
    // Only the index bits of the loading beat's ID are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `VD_ENTRY_W-1:0] rb_load_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // Fan-out records to the pooling unit
    output wire                     pb_valid,
    input  wire                     pb_ready,
    output wire [   `VD_SLOT_W-1:0] pb_slot,
    output wire [    `VD_GEN_W-1:0] pb_gen,
    output wire [   `VD_BEAT_W-1:0] pb_beat,
    output wire [`VD_ROWDATA_W-1:0] pb_data,
    output wire [    `VD_WGT_W-1:0] pb_weight,
    output wire [   `VD_MODE_W-1:0] pb_mode,
    output wire [    `VD_FMT_W-1:0] pb_fmt,
    output wire [   `VD_FRAC_W-1:0] pb_frac,
    output wire [   `VD_QHDR_W-1:0] pb_qhdr,
    output wire [  `VD_CAUSE_W-1:0] pb_cause,
    output wire                     pb_last,

    // Fill beats and expiries to the cache
    output wire                     fb_valid,
    output wire [  `VD_ENTRY_W-1:0] fb_entry,
    output wire [   `VD_BEAT_W-1:0] fb_beat,
    output wire [`VD_ROWDATA_W-1:0] fb_data,
    output wire                     fb_err,
    output wire                     fb_last,
    output wire [   `VD_FCTX_W-1:0] fb_fctx,
    output wire                     fx_valid,
    output wire [  `VD_ENTRY_W-1:0] fx_entry,

    output wire evt_merge,
    output wire evt_expire
);

  // SIZES
  localparam INDEX_W = $clog2(NUM_READS);
  localparam NODE_COUNT = 2 * NUM_READS;
  localparam NODE_W = $clog2(NODE_COUNT);
  localparam ENTRY_COUNT_W = $clog2(NUM_READS + 1);
  localparam NODE_COUNT_W = $clog2(NODE_COUNT + 1);
  localparam KEY_W = 1 + `VD_TBL_W + `VD_ROW_W;
  localparam TAG_W = 2;
  localparam FANOUT_W = 6;
  localparam SEQ_W = 2;
  localparam FILL_W = 1 + SEQ_W + `VD_FCTX_W;
  localparam REQ_W = `VD_SLOT_W + `VD_GEN_W + KEY_W + `VD_ADDR_W + 1 + `VD_BEATS_W + `VD_WGT_W +
      `VD_MODE_W + `VD_FMT_W + `VD_FRAC_W + FILL_W;
  localparam ENTRY_DATA_W = `VD_ADDR_W + 1 + `VD_BEATS_W;
  localparam REQ_DEPTH = 2;
  localparam AR_QUEUE_DEPTH = 4;
  localparam [FANOUT_W-1:0] LAST_FANOUT = `VD_MAX_FANOUT - 1;
  localparam [ENTRY_COUNT_W-1:0] ALL_ENTRIES = NUM_READS[ENTRY_COUNT_W-1:0];

  // ENTRY STATES
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_FREE = 3'd0;
  localparam [STATE_W-1:0] ST_OPEN = 3'd1;  // read pending, takes merges
  localparam [STATE_W-1:0] ST_CLOSED = 3'd2;  // no more merges, delivers
  localparam [STATE_W-1:0] ST_EXPIRED = 3'd3;  // timed out, drains its beats
  localparam [STATE_W-1:0] ST_STALE = 3'd4;  // aborted, drains its beats

  // INTERNAL SIGNALS
  wire                          init_done_next;
  reg                           init_done_reg;
  reg                           idle_reg;

  wire                          req_in_ready;
  wire                          req_valid;
  wire                          req_pop;
  wire [             REQ_W-1:0] req_data;
  wire [                   1:0] req_count;
  wire [        `VD_SLOT_W-1:0] req_slot;
  wire [         `VD_GEN_W-1:0] req_gen;
  wire [             KEY_W-1:0] req_key;
  wire [        `VD_ADDR_W-1:0] req_addr;
  wire                          req_port;
  wire [       `VD_BEATS_W-1:0] req_beats;
  wire [         `VD_WGT_W-1:0] req_weight;
  wire [        `VD_MODE_W-1:0] req_mode;
  wire [         `VD_FMT_W-1:0] req_fmt;
  wire [        `VD_FRAC_W-1:0] req_frac;
  wire [            FILL_W-1:0] req_fill;

  wire                          alloc;
  wire                          append;
  wire [           INDEX_W-1:0] target;
  wire [           INDEX_W-1:0] hit_index;
  wire [            NODE_W-1:0] node;
  wire [             KEY_W-1:0] s2_key;
  wire [        `VD_SLOT_W-1:0] s2_slot;
  wire [         `VD_GEN_W-1:0] s2_gen;
  wire [        `VD_ADDR_W-1:0] s2_addr;
  wire                          s2_port;
  wire [       `VD_BEATS_W-1:0] s2_beats;
  wire [         `VD_WGT_W-1:0] s2_weight;
  wire [        `VD_MODE_W-1:0] s2_mode;
  wire [         `VD_FMT_W-1:0] s2_fmt;
  wire [        `VD_FRAC_W-1:0] s2_frac;
  wire [            FILL_W-1:0] s2_fill;
  wire                          cam_busy;

  wire                          free_entry_valid;
  wire [           INDEX_W-1:0] free_entry;
  wire [     ENTRY_COUNT_W-1:0] free_entry_count;
  wire                          free_entry_push;
  wire [           INDEX_W-1:0] free_entry_index;
  wire                          free_node_valid;
  wire [            NODE_W-1:0] free_node;
  wire [      NODE_COUNT_W-1:0] free_node_count;
  wire                          node_free_valid;
  wire [            NODE_W-1:0] node_free_index;

  wire                          timeout_valid;
  wire [           INDEX_W-1:0] timeout_entry;
  wire                          timeout_pop;
  wire [     ENTRY_COUNT_W-1:0] timeout_count;
  wire                          expire_valid;
  wire [           INDEX_W-1:0] expire_entry;

  wire [           INDEX_W-1:0] event_entry;
  wire                          event_close;
  wire                          event_poison;
  wire                          event_done;
  wire                          event_clear_pending;
  wire                          event_free;
  reg                           walk_free_reg;
  reg  [           INDEX_W-1:0] walk_free_entry_reg;
  wire                          walk_idle;

  wire                          ar_queue_ready;
  wire                          ar_queue_valid;
  wire [           INDEX_W-1:0] ar_queue_entry;
  wire [                   2:0] ar_queue_count;
  wire                          ar_issue;
  wire                          ar_drop;
  reg                           ar_valid_reg;
  reg  [           INDEX_W-1:0] ar_entry_reg;
  reg                           ar_cancel_reg;
  wire                          ar_cancel_free;
  wire                          wd_fire;
  wire [      ENTRY_DATA_W-1:0] entry_rd_data;

  wire [           INDEX_W-1:0] rb_index = rb_entry[INDEX_W-1:0];
  wire                          rb_fire = rb_valid && rb_ready;

  // ENTRY TABLE
  reg  [           STATE_W-1:0] state_reg                                        [0:NUM_READS-1];
  reg  [             KEY_W-1:0] key_reg                                          [0:NUM_READS-1];
  reg  [             TAG_W-1:0] tag_reg                                          [0:NUM_READS-1];
  reg  [            NODE_W-1:0] tail_reg                                         [0:NUM_READS-1];
  reg  [          FANOUT_W-1:0] fanout_reg                                       [0:NUM_READS-1];
  reg  [         NUM_READS-1:0] poison_reg;
  reg  [         NUM_READS-1:0] issued_reg;  // first burst accepted at the port
  reg  [         NUM_READS-1:0] done_reg;  // last beat taken
  reg  [         NUM_READS-1:0] pending_reg;  // timeout walk owed
  reg  [         NUM_READS-1:0] fill_reg;  // beats go to the cache

  wire [         NUM_READS-1:0] entry_open;
  wire [         NUM_READS-1:0] entry_live;
  wire [         NUM_READS-1:0] entry_expired;
  wire [         NUM_READS-1:0] entry_stale;
  wire [         NUM_READS-1:0] entry_outstanding;
  wire [   NUM_READS*KEY_W-1:0] entry_key;
  wire [   NUM_READS*TAG_W-1:0] entry_tag;
  wire [  NUM_READS*NODE_W-1:0] entry_tail;
  wire [NUM_READS*FANOUT_W-1:0] entry_fanout;

  // FILL EPOCH
  // The cache's 1-bit epoch is counted here in two bits, so a request still queued behind two
  // later epoch changes cannot alias the current epoch and start a fill of an old one.
  wire                          mq_fire = mq_valid && mq_ready;
  reg                           epoch_reg;
  reg  [             SEQ_W-1:0] seq_reg;
  wire                          epoch_clear = mq_fire && (mq_epoch != epoch_reg);
  wire [             SEQ_W-1:0] mq_seq = epoch_clear ? seq_reg + 1'b1 : seq_reg;

  wire                          s2_fill_flag;
  wire [             SEQ_W-1:0] s2_fill_seq;
  wire [        `VD_FCTX_W-1:0] s2_fctx;
  assign {s2_fill_flag, s2_fill_seq, s2_fctx} = s2_fill;
  wire alloc_fill = alloc && s2_fill_flag && (s2_fill_seq == seq_reg) && !epoch_clear;

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg <= 1'b0;
      seq_reg   <= {SEQ_W{1'b0}};
    end else if (epoch_clear) begin
      epoch_reg <= mq_epoch;
      seq_reg   <= mq_seq;
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < NUM_READS; entry = entry + 1) begin : g_entry
      wire alloc_here = alloc && (target == entry);
      wire append_here = append && (target == entry);
      wire event_here = (event_entry == entry);
      wire free_here = (free_entry_push && (free_entry_index == entry));
      wire issue_here = (ar_start0 && (ar_start0_entry[INDEX_W-1:0] == entry)) ||
          (ar_start1 && (ar_start1_entry[INDEX_W-1:0] == entry));
      wire expire_here = expire_valid && (expire_entry == entry);

      // Later assignments win: closing, expiry, abort and finally freeing.
      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg[entry]   <= ST_FREE;
          tag_reg[entry]     <= {TAG_W{1'b0}};
          poison_reg[entry]  <= 1'b0;
          issued_reg[entry]  <= 1'b0;
          done_reg[entry]    <= 1'b0;
          pending_reg[entry] <= 1'b0;
        end else if (alloc_here) begin
          state_reg[entry]   <= ST_OPEN;
          tag_reg[entry]     <= tag_reg[entry] + 1'b1;
          poison_reg[entry]  <= 1'b0;
          issued_reg[entry]  <= 1'b0;
          done_reg[entry]    <= 1'b0;
          pending_reg[entry] <= 1'b0;
        end else begin
          if (append_here && (fanout_reg[entry] == LAST_FANOUT)) begin
            state_reg[entry] <= ST_CLOSED;
          end
          if (event_close && event_here) begin
            state_reg[entry] <= ST_CLOSED;
          end
          if (expire_here) begin
            state_reg[entry]   <= ST_EXPIRED;
            pending_reg[entry] <= 1'b1;
          end
          if (abort && (state_reg[entry] != ST_FREE)) begin
            state_reg[entry] <= ST_STALE;
          end
          if (free_here) begin
            state_reg[entry] <= ST_FREE;
          end
          if (event_poison && event_here) begin
            poison_reg[entry] <= 1'b1;
          end
          if (event_done && event_here) begin
            done_reg[entry] <= 1'b1;
          end
          if (event_clear_pending && event_here) begin
            pending_reg[entry] <= 1'b0;
          end
          if (issue_here) begin
            issued_reg[entry] <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n || epoch_clear) begin
          fill_reg[entry] <= 1'b0;
        end else if (alloc_here) begin
          fill_reg[entry] <= alloc_fill;
        end
      end

      always @(posedge clk) begin
        if (alloc_here) begin
          key_reg[entry]    <= s2_key;
          tail_reg[entry]   <= node;
          fanout_reg[entry] <= {{(FANOUT_W - 1) {1'b0}}, 1'b1};
        end else if (append_here) begin
          tail_reg[entry]   <= node;
          fanout_reg[entry] <= fanout_reg[entry] + 1'b1;
        end
      end

      assign entry_open[entry] = (state_reg[entry] == ST_OPEN);
      assign entry_live[entry] = (state_reg[entry] == ST_OPEN) || (state_reg[entry] == ST_CLOSED);
      assign entry_expired[entry] = (state_reg[entry] == ST_EXPIRED);
      assign entry_stale[entry] = (state_reg[entry] == ST_STALE);
      assign entry_outstanding[entry] = entry_live[entry] && issued_reg[entry] && !done_reg[entry];
      assign entry_key[entry*KEY_W+:KEY_W] = key_reg[entry];
      assign entry_tag[entry*TAG_W+:TAG_W] = tag_reg[entry];
      assign entry_tail[entry*NODE_W+:NODE_W] = tail_reg[entry];
      assign entry_fanout[entry*FANOUT_W+:FANOUT_W] = fanout_reg[entry];
    end
  endgenerate

  // INPUT BUFFER
  assign mq_ready = init_done_reg && req_in_ready;

  vd_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(REQ_DEPTH)
  ) u_req (
      .clk(clk),
      .rst_n(rst_n),
      .clear(abort),
      .in_valid(mq_valid && init_done_reg),
      .in_ready(req_in_ready),
      .in_data({
        mq_slot,
        mq_gen,
        mq_bank,
        mq_table,
        mq_row,
        mq_addr,
        mq_port,
        mq_beats,
        mq_weight,
        mq_mode,
        mq_fmt,
        mq_frac,
        mq_fill,
        mq_seq,
        mq_fctx
      }),
      .out_valid(req_valid),
      .out_ready(req_pop),
      .out_data(req_data),
      .count(req_count)
  );

  assign {req_slot, req_gen, req_key, req_addr, req_port, req_beats, req_weight, req_mode, req_fmt,
          req_frac, req_fill} = req_data;

  // KEY MATCH
  vd_mshr_cam #(
      .NUM_READS    (NUM_READS),
      .INDEX_W      (INDEX_W),
      .NODE_W       (NODE_W),
      .ENTRY_COUNT_W(ENTRY_COUNT_W),
      .NODE_COUNT_W (NODE_COUNT_W),
      .KEY_W        (KEY_W),
      .TAG_W        (TAG_W),
      .FILL_W       (FILL_W)
  ) u_cam (
      .clk             (clk),
      .rst_n           (rst_n),
      .abort           (abort),
      .req_valid       (req_valid),
      .req_pop         (req_pop),
      .req_key         (req_key),
      .req_slot        (req_slot),
      .req_gen         (req_gen),
      .req_addr        (req_addr),
      .req_port        (req_port),
      .req_beats       (req_beats),
      .req_weight      (req_weight),
      .req_mode        (req_mode),
      .req_fmt         (req_fmt),
      .req_frac        (req_frac),
      .req_fill        (req_fill),
      .entry_open      (entry_open),
      .entry_key       (entry_key),
      .entry_tag       (entry_tag),
      .beat_valid      (rb_fire),
      .beat_entry      (rb_index),
      .free_entry_valid(free_entry_valid),
      .free_entry      (free_entry),
      .free_entry_count(free_entry_count),
      .free_node_valid (free_node_valid),
      .free_node       (free_node),
      .free_node_count (free_node_count),
      .oldest_valid    (oldest_valid),
      .oldest_slot     (oldest_slot),
      .ar_queue_ready  (ar_queue_ready),
      .alloc           (alloc),
      .append          (append),
      .target          (target),
      .hit_index       (hit_index),
      .node            (node),
      .s2_key          (s2_key),
      .s2_slot         (s2_slot),
      .s2_gen          (s2_gen),
      .s2_addr         (s2_addr),
      .s2_port         (s2_port),
      .s2_beats        (s2_beats),
      .s2_weight       (s2_weight),
      .s2_mode         (s2_mode),
      .s2_fmt          (s2_fmt),
      .s2_frac         (s2_frac),
      .s2_fill         (s2_fill),
      .busy            (cam_busy)
  );

  // FREE LISTS
  // An entry the walker frees reaches the free list a cycle later, which keeps the entry state
  // lookup behind the walker's choice off the list's RAM pins. Entries of reads that never left
  // the engine wait for a cycle without one: the read cancelled in the AR register, then a stale
  // read at the queue's head, then a read the read master withdrew.
  always @(posedge clk) begin
    if (!rst_n) begin
      walk_free_reg <= 1'b0;
    end else begin
      walk_free_reg <= event_free;
    end
  end

  always @(posedge clk) begin
    if (event_free) begin
      walk_free_entry_reg <= event_entry;
    end
  end

  assign free_entry_push = walk_free_reg || ar_cancel_free || ar_drop || wd_fire;
  assign free_entry_index = walk_free_reg ? walk_free_entry_reg :
                            ar_cancel_reg ? ar_entry_reg :
                            ar_drop ? ar_queue_entry :
                            wd_entry[INDEX_W-1:0];

  vd_mshr_queue #(
      .COUNT(NUM_READS),
      .FILL (1)
  ) u_free_entries (
      .clk       (clk),
      .rst_n     (rst_n),
      .restart   (1'b0),
      .push      (free_entry_push),
      .push_index(free_entry_index),
      .head_valid(free_entry_valid),
      .head_index(free_entry),
      .pop       (alloc),
      .count     (free_entry_count)
  );

  // An abort hands every node back at once. Stale entries never read their lists again.
  vd_mshr_queue #(
      .COUNT(NODE_COUNT),
      .FILL (1)
  ) u_free_nodes (
      .clk       (clk),
      .rst_n     (rst_n),
      .restart   (abort),
      .push      (node_free_valid),
      .push_index(node_free_index),
      .head_valid(free_node_valid),
      .head_index(free_node),
      .pop       (alloc || append),
      .count     (free_node_count)
  );

  // WATCHDOG
  vd_mshr_expire #(
      .NUM_READS(NUM_READS),
      .INDEX_W  (INDEX_W)
  ) u_expire (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (abort),
      .cfg_wdog_cycles(cfg_wdog_cycles),
      .pause          (row_pause),
      .start0_valid   (ar_start0),
      .start0_entry   (ar_start0_entry[INDEX_W-1:0]),
      .start1_valid   (ar_start1),
      .start1_entry   (ar_start1_entry[INDEX_W-1:0]),
      .outstanding    (entry_outstanding),
      .last_valid     (rb_fire && rb_last),
      .last_entry     (rb_index),
      .expire_valid   (expire_valid),
      .expire_entry   (expire_entry)
  );

  // The queue cannot overflow, because an entry waits here at most once.
  vd_mshr_queue #(
      .COUNT(NUM_READS),
      .FILL (0)
  ) u_timeouts (
      .clk       (clk),
      .rst_n     (rst_n),
      .restart   (1'b0),
      .push      (expire_valid),
      .push_index(expire_entry),
      .head_valid(timeout_valid),
      .head_index(timeout_entry),
      .pop       (timeout_pop),
      .count     (timeout_count)
  );

  // FAN-OUT WALKER
  vd_mshr_walk #(
      .NUM_READS(NUM_READS),
      .INDEX_W  (INDEX_W),
      .NODE_W   (NODE_W),
      .FANOUT_W (FANOUT_W)
  ) u_walk (
      .clk                (clk),
      .rst_n              (rst_n),
      .abort              (abort),
      .init_done          (init_done_reg),
      .rb_valid           (rb_valid),
      .rb_ready           (rb_ready),
      .rb_entry           (rb_index),
      .rb_beat            (rb_beat),
      .rb_data            (rb_data),
      .rb_err             (rb_err),
      .rb_last            (rb_last),
      .timeout_valid      (timeout_valid),
      .timeout_entry      (timeout_entry),
      .timeout_pop        (timeout_pop),
      .entry_live         (entry_live),
      .entry_expired      (entry_expired),
      .entry_poison       (poison_reg),
      .entry_done         (done_reg),
      .entry_pending      (pending_reg),
      .entry_tail         (entry_tail),
      .entry_fanout       (entry_fanout),
      .event_entry        (event_entry),
      .event_close        (event_close),
      .event_poison       (event_poison),
      .event_done         (event_done),
      .event_clear_pending(event_clear_pending),
      .event_free         (event_free),
      .node_wr_en         (alloc || append),
      .node_wr_index      (node),
      .node_wr_slot       (s2_slot),
      .node_wr_gen        (s2_gen),
      .node_wr_weight     (s2_weight),
      .node_wr_mode       (s2_mode),
      .node_wr_fmt        (s2_fmt),
      .node_wr_frac       (s2_frac),
      .node_wr_link       (append ? tail_reg[hit_index] : {NODE_W{1'b0}}),
      .node_free_valid    (node_free_valid),
      .node_free_index    (node_free_index),
      .pb_valid           (pb_valid),
      .pb_ready           (pb_ready),
      .pb_slot            (pb_slot),
      .pb_gen             (pb_gen),
      .pb_beat            (pb_beat),
      .pb_data            (pb_data),
      .pb_weight          (pb_weight),
      .pb_mode            (pb_mode),
      .pb_fmt             (pb_fmt),
      .pb_frac            (pb_frac),
      .pb_qhdr            (pb_qhdr),
      .pb_cause           (pb_cause),
      .pb_last            (pb_last),
      .idle               (walk_idle)
  );

  // AR ISSUE
  // Reads of entries that went stale before issue are dropped and their entries freed.
  vd_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(AR_QUEUE_DEPTH)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (alloc),
      .in_ready (ar_queue_ready),
      .in_data  (target),
      .out_valid(ar_queue_valid),
      .out_ready(ar_issue || ar_drop),
      .out_data (ar_queue_entry),
      .count    (ar_queue_count)
  );

  wire ar_head_stale = entry_stale[ar_queue_entry];

  assign ar_issue = ar_queue_valid && !ar_head_stale && !abort && !ar_cancel_reg &&
      (!ar_valid_reg || ar_ready);
  assign ar_drop = ar_queue_valid && ar_head_stale && !walk_free_reg && !ar_cancel_reg;
  assign ar_cancel_free = ar_cancel_reg && !walk_free_reg;
  assign wd_ready = !walk_free_reg && !ar_cancel_reg && !(ar_queue_valid && ar_head_stale);
  assign wd_fire = wd_valid && wd_ready;

  // An allocation always takes the head of the free list, so the RAMs written only by
  // allocations take their address from there and not from the hit decision.
  // RAM enables are held off in reset, when the flags they come from are not yet known.
  vd_ram_1r1w #(
      .WIDTH(ENTRY_DATA_W),
      .DEPTH(NUM_READS)
  ) u_entry_ram (
      .clk    (clk),
      .wr_en  (rst_n && alloc),
      .wr_addr(free_entry),
      .wr_data({s2_addr, s2_port, s2_beats}),
      .rd_en  (rst_n && ar_issue),
      .rd_addr(ar_queue_entry),
      .rd_data(entry_rd_data)
  );

  // A read still in the AR register at an abort never reaches a port. It is taken back, and
  // its entry goes to the free list like a withdrawn read's.
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg  <= 1'b0;
      ar_cancel_reg <= 1'b0;
    end else begin
      if (ar_issue) begin
        ar_valid_reg <= 1'b1;
      end else if (ar_ready || abort) begin
        ar_valid_reg <= 1'b0;
      end
      if (abort && ar_valid_reg && !ar_ready) begin
        ar_cancel_reg <= 1'b1;
      end else if (!walk_free_reg) begin
        ar_cancel_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_issue) begin
      ar_entry_reg <= ar_queue_entry;
    end
  end

  assign ar_valid = ar_valid_reg;
  generate
    if (INDEX_W < `VD_ENTRY_W) begin : g_entry_pad
      assign ar_entry = {{(`VD_ENTRY_W - INDEX_W) {1'b0}}, ar_entry_reg};
    end else begin : g_entry_full
      assign ar_entry = ar_entry_reg;
    end
  endgenerate
  assign {ar_addr, ar_port, ar_beats} = entry_rd_data;

  // FILL TAP
  // Every allocation writes its fill context, which keeps the epoch check off the RAM's enable.
  // The word is read only for entries whose fill flag is set.
  // The context RAM is read as the read master's beat register loads, so its word sits beside
  // the beat the walker takes. A beat taken in the abort cycle is not sent, as its entry goes
  // stale at that edge.
  wire [`VD_FCTX_W-1:0] fill_rd_data;

  vd_ram_1r1w #(
      .WIDTH(`VD_FCTX_W),
      .DEPTH(NUM_READS)
  ) u_fill_ram (
      .clk    (clk),
      .wr_en  (rst_n && alloc),
      .wr_addr(free_entry),
      .wr_data(s2_fctx),
      .rd_en  (rst_n && rb_load),
      .rd_addr(rb_load_entry[INDEX_W-1:0]),
      .rd_data(fill_rd_data)
  );

  assign fb_valid = rb_fire && !abort && entry_live[rb_index] && fill_reg[rb_index];
  assign fb_entry = rb_entry;
  assign fb_beat  = rb_beat;
  assign fb_data  = rb_data;
  assign fb_err   = rb_err;
  assign fb_last  = rb_last;
  assign fb_fctx  = fill_rd_data;
  assign fx_valid = expire_valid && fill_reg[expire_entry];

  generate
    if (INDEX_W < `VD_ENTRY_W) begin : g_fx_pad
      assign fx_entry = {{(`VD_ENTRY_W - INDEX_W) {1'b0}}, expire_entry};
    end else begin : g_fx_full
      assign fx_entry = expire_entry;
    end
  endgenerate

  // INIT AND IDLE
  assign init_done_next = init_done_reg || (free_entry_valid && free_node_valid);

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg <= 1'b0;
      idle_reg      <= 1'b0;
    end else begin
      init_done_reg <= init_done_next;
      idle_reg <= (free_entry_count == ALL_ENTRIES) && (req_count == 2'd0) && !cam_busy &&
          (ar_queue_count == 3'd0) && !ar_valid_reg && !ar_cancel_reg && walk_idle && (timeout_count == {ENTRY_COUNT_W{1'b0}});
    end
  end

  assign init_done  = init_done_reg;
  assign idle       = idle_reg;
  assign evt_merge  = append;
  assign evt_expire = expire_valid;

endmodule
