// Unit testbench for the miss tracker.
`include "vd_defines.vh"

module tb_mshr #(
    parameter NUM_READS = 32,
    parameter ROW_PORTS = 2
);

  localparam NUM_SLOTS = 64;
  localparam MAX_FANOUT = `VD_MAX_FANOUT;
  localparam RESERVE = `VD_CREDIT_RESERVE;
  localparam INIT_LIMIT = NUM_READS + 8;
  localparam ABORT_IDLE_LIMIT = 2000;
  localparam WATCHDOG_CYCLES = 4_000_000;
  localparam longint HOLD = 64'h7fff_ffff_ffff;
  localparam [7:0] CAUSE_ROW_ERR = 8'(1 << `VD_CAUSE_ROW_ERR);
  localparam [7:0] CAUSE_TIMEOUT = 8'(1 << `VD_CAUSE_ROW_TIMEOUT);
  // Input buffer and stage 2 of the tracker hold requests beyond its nodes.
  localparam PIPE_REQUESTS = 3;
  // Row ARs a port may still accept from the abort cycle on: its AR slice and a split's second
  // half
  localparam ABORT_ARS = 3;
  // Beats of the other port that the arbiter can let ahead of a beat in a port's slice
  localparam OTHER_PORT_BEATS = (ROW_PORTS == 2) ? 2 : 0;

  // REQUEST STATES
  localparam REQ_QUEUED = 0;
  localparam REQ_ACCEPTED = 1;
  localparam REQ_DONE = 2;
  localparam REQ_ABORTED = 3;

  localparam OUT_DATA = 1;
  localparam OUT_ERR = 2;
  localparam OUT_TIMEOUT = 3;

  // DUT SIGNALS
  reg                      clk;
  reg                      rst_n;
  reg                      abort;
  reg                      abort_request;
  wire                     idle;
  wire                     init_done;
  reg  [             31:0] cfg_wdog_cycles;
  reg                      oldest_valid;
  reg  [   `VD_SLOT_W-1:0] oldest_slot;
  reg                      mq_valid;
  wire                     mq_ready;
  reg  [   `VD_SLOT_W-1:0] mq_slot;
  reg  [    `VD_GEN_W-1:0] mq_gen;
  reg                      mq_bank;
  reg  [    `VD_TBL_W-1:0] mq_table;
  reg  [    `VD_ROW_W-1:0] mq_row;
  reg  [   `VD_ADDR_W-1:0] mq_addr;
  reg                      mq_port;
  reg  [  `VD_BEATS_W-1:0] mq_beats;
  reg  [    `VD_WGT_W-1:0] mq_weight;
  reg  [   `VD_MODE_W-1:0] mq_mode;
  reg  [    `VD_FMT_W-1:0] mq_fmt;
  reg  [   `VD_FRAC_W-1:0] mq_frac;
  reg                      mq_fill;
  reg  [   `VD_FCTX_W-1:0] mq_fctx;
  reg                      mq_epoch;
  wire                     ar_valid;
  wire                     ar_ready;
  wire [  `VD_ENTRY_W-1:0] ar_entry;
  wire [   `VD_ADDR_W-1:0] ar_addr;
  wire [  `VD_BEATS_W-1:0] ar_beats;
  wire                     ar_port;
  wire                     rb_valid;
  wire                     rb_ready;
  wire [  `VD_ENTRY_W-1:0] rb_entry;
  wire [   `VD_BEAT_W-1:0] rb_beat;
  wire [`VD_ROWDATA_W-1:0] rb_data;
  wire                     rb_err;
  wire                     rb_last;
  wire                     row_pause;
  wire                     ar_start0;
  wire [  `VD_ENTRY_W-1:0] ar_start0_entry;
  wire                     ar_start1;
  wire [  `VD_ENTRY_W-1:0] ar_start1_entry;
  wire                     wd_valid;
  wire                     wd_ready;
  wire [  `VD_ENTRY_W-1:0] wd_entry;
  wire                     rb_load;
  wire [  `VD_ENTRY_W-1:0] rb_load_entry;
  wire                     fb_valid;
  wire [  `VD_ENTRY_W-1:0] fb_entry;
  wire [   `VD_BEAT_W-1:0] fb_beat;
  wire [`VD_ROWDATA_W-1:0] fb_data;
  wire                     fb_err;
  wire                     fb_last;
  wire [   `VD_FCTX_W-1:0] fb_fctx;
  wire                     fx_valid;
  wire [  `VD_ENTRY_W-1:0] fx_entry;
  wire                     pb_valid;
  reg                      pb_ready;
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
  wire                     evt_merge;
  wire                     evt_expire;
  wire                     evt_row_ar      [2];
  wire                     evt_row_beat    [2];
  wire                     evt_row_hold    [2];

  // ROW PORTS
  wire [  `VD_ENTRY_W-1:0] arid            [2];
  wire [   `VD_ADDR_W-1:0] araddr          [2];
  wire [              7:0] arlen           [2];
  wire [              2:0] arsize          [2];
  wire [              1:0] arburst         [2];
  wire                     arvalid         [2];
  reg                      arready         [2];
  reg  [  `VD_ENTRY_W-1:0] rid             [2];
  reg  [`VD_ROWDATA_W-1:0] rdata           [2];
  reg  [              1:0] rresp           [2];
  reg                      rlast           [2];
  reg                      rvalid          [2];
  wire                     rready          [2];

  vd_mshr #(
      .NUM_READS(NUM_READS)
  ) u_mshr (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (abort),
      .idle           (idle),
      .init_done      (init_done),
      .cfg_wdog_cycles(cfg_wdog_cycles),
      .oldest_valid   (oldest_valid),
      .oldest_slot    (oldest_slot),
      .mq_valid       (mq_valid),
      .mq_ready       (mq_ready),
      .mq_slot        (mq_slot),
      .mq_gen         (mq_gen),
      .mq_bank        (mq_bank),
      .mq_table       (mq_table),
      .mq_row         (mq_row),
      .mq_addr        (mq_addr),
      .mq_port        (mq_port),
      .mq_beats       (mq_beats),
      .mq_weight      (mq_weight),
      .mq_mode        (mq_mode),
      .mq_fmt         (mq_fmt),
      .mq_frac        (mq_frac),
      .mq_fill        (mq_fill),
      .mq_fctx        (mq_fctx),
      .mq_epoch       (mq_epoch),
      .ar_valid       (ar_valid),
      .ar_ready       (ar_ready),
      .ar_entry       (ar_entry),
      .ar_addr        (ar_addr),
      .ar_beats       (ar_beats),
      .ar_port        (ar_port),
      .ar_start0      (ar_start0),
      .ar_start0_entry(ar_start0_entry),
      .ar_start1      (ar_start1),
      .ar_start1_entry(ar_start1_entry),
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
      .rb_load_entry  (rb_load_entry),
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

  vd_axi_rd #(
      .NUM_READS(NUM_READS),
      .ROW_PORTS(ROW_PORTS)
  ) u_axi_rd (
      .clk               (clk),
      .rst_n             (rst_n),
      .port_rst_n0       (rst_n),
      .port_rst_n1       (rst_n),
      .abort             (abort),
      .ar_valid          (ar_valid),
      .ar_ready          (ar_ready),
      .ar_entry          (ar_entry),
      .ar_addr           (ar_addr),
      .ar_beats          (ar_beats),
      .ar_port           (ar_port),
      .rb_valid          (rb_valid),
      .rb_ready          (rb_ready),
      .rb_entry          (rb_entry),
      .rb_beat           (rb_beat),
      .rb_data           (rb_data),
      .rb_err            (rb_err),
      .rb_last           (rb_last),
      .rb_load           (rb_load),
      .rb_load_entry     (rb_load_entry),
      .ar_start0         (ar_start0),
      .ar_start0_entry   (ar_start0_entry),
      .ar_start1         (ar_start1),
      .ar_start1_entry   (ar_start1_entry),
      .wd_valid          (wd_valid),
      .wd_ready          (wd_ready),
      .wd_entry          (wd_entry),
      .row_pause         (row_pause),
      .evt_row_ar0       (evt_row_ar[0]),
      .evt_row_ar1       (evt_row_ar[1]),
      .evt_row_beat0     (evt_row_beat[0]),
      .evt_row_beat1     (evt_row_beat[1]),
      .evt_row_hold0     (evt_row_hold[0]),
      .evt_row_hold1     (evt_row_hold[1]),
      .m_axi_row0_arid   (arid[0]),
      .m_axi_row0_araddr (araddr[0]),
      .m_axi_row0_arlen  (arlen[0]),
      .m_axi_row0_arsize (arsize[0]),
      .m_axi_row0_arburst(arburst[0]),
      .m_axi_row0_arvalid(arvalid[0]),
      .m_axi_row0_arready(arready[0]),
      .m_axi_row0_rid    (rid[0]),
      .m_axi_row0_rdata  (rdata[0]),
      .m_axi_row0_rresp  (rresp[0]),
      .m_axi_row0_rlast  (rlast[0]),
      .m_axi_row0_rvalid (rvalid[0]),
      .m_axi_row0_rready (rready[0]),
      .m_axi_row1_arid   (arid[1]),
      .m_axi_row1_araddr (araddr[1]),
      .m_axi_row1_arlen  (arlen[1]),
      .m_axi_row1_arsize (arsize[1]),
      .m_axi_row1_arburst(arburst[1]),
      .m_axi_row1_arvalid(arvalid[1]),
      .m_axi_row1_arready(arready[1]),
      .m_axi_row1_rid    (rid[1]),
      .m_axi_row1_rdata  (rdata[1]),
      .m_axi_row1_rresp  (rresp[1]),
      .m_axi_row1_rlast  (rlast[1]),
      .m_axi_row1_rvalid (rvalid[1]),
      .m_axi_row1_rready (rready[1])
  );

  // MODEL OBJECTS
  typedef class request_c;

  class row_c;
    int                  index;
    bit                  bank;
    bit [           5:0] table_id;
    bit [ `VD_ROW_W-1:0] row;
    bit [`VD_ADDR_W-1:0] addr;
    bit                  port;
    int                  beats;
    bit [ `VD_FMT_W-1:0] fmt;
    bit [`VD_FRAC_W-1:0] frac;
  endclass

  class read_c;
    int             serial;
    row_c           row;
    int             id;
    int             port;
    longint         ar_cycle;
    longint         ar_counted;
    longint         latency;
    int             bus_beats;
    int             rb_beats;
    bit             err                                                [8];
    bit       [1:0] resp                                               [8];
    bit             bad;
    int             first_err;
    bit             bus_done;
    longint         last_bus_cycle;
    longint         first_rb_cycle;
    longint         last_rb_cycle;
    longint         last_rb_counted;
    bit             rb_done;
    int             served;
    request_c       owner;  // request whose allocation issued the read
  endclass

  class burst_c;
    read_c  rd;
    int     first_beat;
    int     beats;
    int     sent;
    longint ready_cycle;
  endclass

  class bag_c;
    int                      number;
    bit     [`VD_SLOT_W-1:0] slot;
    int                      size;
    int                      done;
    longint                  oldest_since;
  endclass

  class request_c;
    int                      id;
    bag_c                    bag;
    bit     [`VD_SLOT_W-1:0] slot;
    bit     [ `VD_GEN_W-1:0] gen;
    row_c                    row;
    bit     [ `VD_WGT_W-1:0] weight;
    bit     [`VD_MODE_W-1:0] mode;
    longint                  accept_cycle;
    int                      state;
    int                      next_beat;
    int                      serial;
    int                      outcome;
    bit                      fill;
    bit     [`VD_FCTX_W-1:0] fctx;
    bit                      epoch;
    int                      epoch_count;  // epoch changes taken by the tracker up to this request
    read_c                   owned_read;
  endclass

  // MODEL STATE
  row_c rows[$];
  row_c row_by_addr[longint];
  read_c reads[int];
  read_c reads_of_row[int][$];
  burst_c bursts[NUM_READS][$];
  read_c rb_side[NUM_READS][$];
  read_c split_open[NUM_READS];
  bit hold_rows[int];
  bit bad_rows[int];
  bit bad_first_rows[int];
  request_c tokens[int];
  request_c send_q[$];
  bag_c bags[$];
  bit slot_busy[NUM_SLOTS];
  row_c hot[$];

  int errors;
  int checks;
  longint cycle;
  longint counted;
  bit pause_last = 0;
  bit port_hold_last[2];
  bit port_ar_last[2];
  bit port_beat_last[2];
  int next_serial;
  int next_request;
  int next_bag;
  bit [`VD_GEN_W-1:0] gen;

  // FILL MODEL
  request_c entry_owner[NUM_READS];
  bit entry_fill[NUM_READS];
  bit entry_expired[NUM_READS];
  bit entry_cleared[NUM_READS];
  int entry_fb_next[NUM_READS];
  bit send_epoch;
  bit tracker_epoch;
  int epoch_count;

  // KNOBS
  int ar_ready_pct;
  bit ar_hold[2];  // ARREADY held low
  bit rate_cap[2];  // one R beat in two cycles
  int port1_pct;  // rows placed on port 1
  int r_gap_pct;
  int lat_min;
  int lat_max;
  int late_pct;
  int late_min;
  int late_max;
  int err_read_pct;
  bit freeze;
  int pb_ready_pct;
  int mq_pct;
  int hot_pct;
  int split_pct;
  int beats_max;
  int beats_min;
  int abort_per_mille;
  bit bound_check;
  bit strict_abort;
  bit oldest_override;
  bit [`VD_SLOT_W-1:0] oldest_override_slot;
  bit oldest_override_valid;
  int fill_pct;
  int epoch_pct;
  bit int4_passes;
  bit second_pass;

  // COUNTERS
  int merges;
  int live_requests;
  int live_reads;
  int live_history[2];
  int reads_history[2];
  int expiries;
  int row_reads;
  int accepted;
  int outcomes[4];
  int aborts;
  int leaks;
  longint abort_cycle;
  int ars_after_abort[2];
  int most_ars_after_abort;
  int wrong_port;
  int max_fanout_seen;
  int bound_checks;
  longint last_bus_beat_cycle;
  int fill_allocs;
  int fill_records;
  int fill_rows;
  int fill_expiries;
  int epoch_changes;
  int header_checks;

  // race coverage
  int cov_first_beat_race;
  int cov_expiry_merge;
  int cov_abort_merge;
  int cov_expiry_race;
  int cov_fanout_close;
  int cov_entry_reserve;
  int cov_node_reserve;
  int cov_split;
  int cov_stale_drop;
  int cov_abort_stalled;
  int cov_fill_cleared;
  int cov_merge_fill;
  int cov_fill_split;
  int cov_header_next_cycle;
  int cov_header_merged;
  int cov_header_split;
  int cov_header_error;
  int cov_int4_hold;
  int cov_both_start;
  int cov_both_start_lost;
  int cov_withdraw;
  int cov_withdraw_both;
  int cov_ar_cancel;
  bit queues_full;  // both port queues full in the last cycle
  int port1_sva_failures = 0;
  int cov_split_port[2];
  int cov_queue_blocks_other;
  int cov_port_held[2];
  int cov_queue_full[2];
  int cov_capped_beats[2];
  int port_reads[2];
  int queue_waits;  // a read waits for a full port queue
  int r_busy;  // cycles with an R beat on either port
  int bandwidth_cycles;
  bit bandwidth_window;
  int port_expiries[2];

  // memory driver state
  bit r_presenting[2];
  int r_id[2];
  longint last_r_cycle[2];
  bit mq_taken;

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // HELPERS
  function automatic void fail(string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endfunction

  function automatic bit [63:0] mix64(bit [63:0] value);
    bit [63:0] z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Every read returns its own version of the row, so a record names the read that served it.
  // The low word, which is the header on the first beat, differs from beat to beat.
  function automatic bit [511:0] beat_data(int serial, int beat, bit [63:0] addr);
    bit [`VD_ROWDATA_W-1:0] data;
    bit [63:0] seed;
    seed = mix64(addr ^ {32'(serial), 32'(beat)});
    data[31:0] = seed[63:32];
    for (int word = 2; word < 8; word++) begin
      seed = mix64(seed);
      data[word*64+:64] = seed;
    end
    data[63:32]   = serial;
    data[127:64]  = addr;
    data[159:128] = beat;
    return data;
  endfunction

  function automatic bit [`VD_QHDR_W-1:0] row_header(read_c rd);
    bit [`VD_ROWDATA_W-1:0] first;
    first = beat_data(rd.serial, 0, rd.row.addr);
    return first[`VD_QHDR_W-1:0];
  endfunction

  function automatic int token_of(bit [2:0] token_gen, bit [5:0] slot, bit [7:0] weight);
    return int'({token_gen, slot, weight});
  endfunction

  function automatic longint upper_age();
    longint step;
    step = (longint'(cfg_wdog_cycles) + 7) / 8;
    return 9 * step + longint'(NUM_READS) + 4;
  endfunction

  function automatic row_c new_row(int beats, bit crossing);
    row_c   row;
    longint offset;
    row          = new();
    row.index    = rows.size();
    row.bank     = 1'($urandom_range(1, 0));
    row.table_id = 6'($urandom_range(63, 0));
    row.row      = row.index * 7 + 3;
    row.beats    = beats;
    row.port     = (ROW_PORTS == 2) && ($urandom_range(99, 0) < port1_pct);
    row.fmt      = 2'(mix64(64'(row.index)) >> 8);
    row.frac     = 5'((mix64(64'(row.index)) >> 16) % (`VD_MAX_FRAC + 1));
    if (crossing && beats > 1) begin
      offset = 4096 - 64 * $urandom_range(beats - 1, 1);
    end else begin
      offset = 64 * $urandom_range(64 - beats, 0);
    end
    row.addr = 64'h0000_0040_0000_0000 + 64'(row.index) * 64'h2000 + 64'(offset);
    rows.push_back(row);
    row_by_addr[row.addr] = row;
    return row;
  endfunction

  function automatic row_c new_row_on(int port, int beats, bit crossing);
    row_c row;
    row = new_row(beats, crossing);
    row.port = (ROW_PORTS == 2) && port != 0;
    return row;
  endfunction

  function automatic row_c pick_row();
    int beats;
    if (hot.size() > 0 && $urandom_range(99, 0) < hot_pct) begin
      return hot[$urandom_range(hot.size()-1, 0)];
    end
    beats = $urandom_range(beats_max, beats_min);
    return new_row(beats, $urandom_range(99, 0) < split_pct);
  endfunction

  function automatic int free_slot();
    int start;
    start = $urandom_range(NUM_SLOTS - 1, 0);
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (!slot_busy[(start+i)%NUM_SLOTS]) return (start + i) % NUM_SLOTS;
    end
    return -1;
  endfunction

  // Queue one bag whose items ask for the given rows, in bag order.
  function automatic bag_c add_bag(int slot, row_c item_rows[$]);
    bag_c                      bag;
    request_c                  request;
    bit       [`VD_MODE_W-1:0] mode;
    if (slot < 0) $fatal(1, "no free slot for a bag");
    bag        = new();
    bag.number = next_bag++;
    bag.slot   = 6'(slot);
    bag.size   = item_rows.size();
    bag.done   = 0;
    if (bags.size() == 0) bag.oldest_since = cycle;
    else bag.oldest_since = HOLD;
    mode            = 2'($urandom_range(3, 0));
    slot_busy[slot] = 1;
    if ($urandom_range(99, 0) < epoch_pct) send_epoch = !send_epoch;
    bags.push_back(bag);
    foreach (item_rows[i]) begin
      request                                = new();
      request.id                             = next_request++;
      request.bag                            = bag;
      request.slot                           = 6'(slot);
      request.gen                            = gen;
      request.row                            = item_rows[i];
      request.weight                         = 8'(i);
      request.mode                           = mode;
      request.state                          = REQ_QUEUED;
      request.serial                         = 0;
      request.next_beat                      = 0;
      request.outcome                        = 0;
      request.fill                           = $urandom_range(99, 0) < fill_pct;
      request.fctx                           = {32'(request.id), 24'($urandom)};
      request.epoch                          = send_epoch;
      tokens[token_of(gen, 6'(slot), 8'(i))] = request;
      send_q.push_back(request);
    end
    return bag;
  endfunction

  // A read the memory holds back until the test releases it
  function automatic bit hold_entry(bit [`VD_ENTRY_W-1:0] id);
    if (int'(id) >= NUM_READS || rb_side[id].size() == 0) return 0;
    return rb_side[id][rb_side[id].size()-1].latency == HOLD;
  endfunction

  function automatic int open_requests();
    return send_q.size() + live_requests;
  endfunction

  function automatic int reads_in_flight();
    return live_reads;
  endfunction

  // MEMORY: AR SIDE
  // Each port answers its own reads. An ID is outstanding on one port at a time, so the bursts
  // of an ID all belong to the port of its current read.
  task automatic take_ar(int port);
    int     id;
    int     beats;
    read_c  rd;
    burst_c burst;
    row_c   row;
    id    = int'(arid[port]);
    beats = int'(arlen[port]) + 1;
    checks++;
    if (id >= NUM_READS) begin
      fail($sformatf("ARID %0d beyond the entries on port %0d", id, port));
      return;
    end
    if (arsize[port] != 3'd6 || arburst[port] != 2'b01 || araddr[port][5:0] != 0)
      fail($sformatf("AR size, burst or alignment wrong on port %0d", port));
    if (arlen[port] > 7) fail("AR longer than a row");
    if ((araddr[port] & 64'hfff) + 64 * beats > 4096) fail("burst crosses 4 KB");
    if (abort || (abort_cycle >= 0 && cycle > abort_cycle)) begin
      ars_after_abort[port]++;
      if (ars_after_abort[port] > most_ars_after_abort)
        most_ars_after_abort = ars_after_abort[port];
    end

    burst = new();
    if (split_open[id] != null) begin
      rd = split_open[id];
      split_open[id] = null;
      burst.first_beat = rd.row.beats - beats;
      if (rd.port != port) fail($sformatf("second half of ID %0d on the other port", id));
      if (araddr[port] != ((rd.row.addr | 64'hfff) + 1) ||
          64'(burst.first_beat) != ((rd.row.addr | 64'hfff) + 1 - rd.row.addr) / 64)
        fail($sformatf("second half of ID %0d at %h does not continue its row", id, araddr[port]));
    end else begin
      if (bursts[id].size() != 0) fail($sformatf("ID %0d reused with beats outstanding", id));
      if (!row_by_addr.exists(araddr[port])) begin
        fail($sformatf("AR for unknown address %h", araddr[port]));
        return;
      end
      row               = row_by_addr[araddr[port]];
      rd                = new();
      rd.serial         = next_serial++;
      rd.row            = row;
      rd.id             = id;
      rd.port           = port;
      rd.ar_cycle       = cycle;
      rd.ar_counted     = counted;
      rd.first_err      = 8;
      rd.first_rb_cycle = -1;
      rd.last_rb_cycle  = -1;
      if (row.port != port) begin
        wrong_port++;
        fail($sformatf("read of row %0d on port %0d, placed on port %0d", row.index, port, row.port
             ));
      end
      for (int beat = 0; beat < 8; beat++) begin
        rd.err[beat]  = 0;
        rd.resp[beat] = 2'b00;
      end
      if (bad_first_rows.exists(row.index)) begin
        rd.err[0]    = 1;
        rd.resp[0]   = 2'b10;
        rd.bad       = 1;
        rd.first_err = 0;
      end else if (bad_rows.exists(row.index) || $urandom_range(99, 0) < err_read_pct) begin
        int beat;
        beat          = $urandom_range(row.beats - 1, 0);
        rd.err[beat]  = 1;
        rd.resp[beat] = ($urandom_range(1, 0) != 0) ? 2'b10 : 2'b11;
        rd.bad        = 1;
        rd.first_err  = beat;
        if (row.beats > 1 && $urandom_range(1, 0) != 0) begin
          beat          = $urandom_range(row.beats - 1, 0);
          rd.err[beat]  = 1;
          rd.resp[beat] = 2'b10;
          if (beat < rd.first_err) rd.first_err = beat;
        end
      end else if (row.beats > 1 && $urandom_range(9, 0) == 0) begin
        rd.resp[$urandom_range(row.beats-1, 0)] = 2'b01;  // EXOKAY is no error
      end
      if (hold_rows.exists(row.index)) rd.latency = HOLD;
      else if ($urandom_range(99, 0) < late_pct)
        rd.latency = longint'($urandom_range(late_max, late_min));
      else rd.latency = longint'($urandom_range(lat_max, lat_min));
      rd.owner = entry_owner[id];
      if (rd.owner == null || rd.owner.row != row) begin
        fail($sformatf("read %0d on entry %0d has no allocating request of its row", rd.serial, id
             ));
      end else begin
        rd.owner.owned_read = rd;
      end
      reads[rd.serial] = rd;
      reads_of_row[row.index].push_back(rd);
      rb_side[id].push_back(rd);
      row_reads++;
      port_reads[port]++;
      live_reads++;
      burst.first_beat = 0;
      if (beats < row.beats) begin
        cov_split++;
        cov_split_port[port]++;
        if (araddr[port] + 64 * beats != ((row.addr | 64'hfff) + 1))
          fail("short burst does not end at the 4 KB boundary");
        split_open[id] = rd;
      end else if (beats != row.beats) begin
        fail($sformatf("AR of %0d beats for a row of %0d", beats, row.beats));
      end
    end
    burst.rd    = rd;
    burst.beats = beats;
    burst.sent  = 0;
    burst.ready_cycle = (rd.latency == HOLD) ? HOLD : cycle + rd.latency;
    bursts[id].push_back(burst);
  endtask

  // Hand a held read's bursts a release cycle.
  function automatic void release_read(read_c rd, longint when);
    rd.latency = when - rd.ar_cycle;
    for (int i = 0; i < bursts[rd.id].size(); i++) begin
      if (bursts[rd.id][i].rd == rd) bursts[rd.id][i].ready_cycle = when;
    end
  endfunction

  function automatic int row_reads_of(row_c row);
    if (!reads_of_row.exists(row.index)) return 0;
    return reads_of_row[row.index].size();
  endfunction

  // MEMORY: R SIDE
  task automatic take_r(int port);
    burst_c burst;
    read_c  rd;
    int     id;
    id    = r_id[port];
    burst = bursts[id][0];
    rd    = burst.rd;
    burst.sent++;
    rd.bus_beats++;
    last_bus_beat_cycle = cycle;
    last_r_cycle[port]  = cycle;
    if (rate_cap[port]) cov_capped_beats[port]++;
    if (burst.sent == burst.beats) void'(bursts[id].pop_front());
    if (rd.bus_beats == rd.row.beats) begin
      rd.bus_done       = 1;
      rd.last_bus_cycle = cycle;
    end
    r_presenting[port] = 0;
  endtask

  // A capped port offers a beat at most every other cycle, counted from its last handshake.
  task automatic drive_r(int port);
    int     ready_ids[$];
    int     id;
    int     beat;
    burst_c burst;
    if (r_presenting[port]) return;
    rvalid[port] = 0;
    if (freeze || $urandom_range(99, 0) < r_gap_pct) return;
    if (rate_cap[port] && last_r_cycle[port] >= cycle) return;
    for (int i = 0; i < NUM_READS; i++) begin
      if (bursts[i].size() != 0 && bursts[i][0].rd.port == port &&
          bursts[i][0].ready_cycle <= cycle)
        ready_ids.push_back(i);
    end
    if (ready_ids.size() == 0) return;
    id           = ready_ids[$urandom_range(ready_ids.size()-1, 0)];
    burst        = bursts[id][0];
    beat         = burst.first_beat + burst.sent;
    rvalid[port] = 1;
    rid[port]    = 8'(id);
    rdata[port]  = beat_data(burst.rd.serial, beat, burst.rd.row.addr);
    if (burst.rd.err[beat]) rdata[port] = ~rdata[port];
    rresp[port] = burst.rd.resp[beat];
    rlast[port] = (burst.sent == burst.beats - 1);
    r_presenting[port] = 1;
    r_id[port] = id;
  endtask

  // BEATS INTO THE TRACKER
  task automatic take_rb();
    int            id;
    int            beat;
    read_c         rd;
    bit    [511:0] expected;
    id = int'(rb_entry);
    checks++;
    if (id >= NUM_READS || rb_side[id].size() == 0) begin
      fail($sformatf("beat for entry %0d with no read outstanding", id));
      return;
    end
    rd   = rb_side[id][0];
    beat = rd.rb_beats;
    if (beat >= rd.bus_beats) fail("beat reached the tracker before the bus took it");
    expected = beat_data(rd.serial, beat, rd.row.addr);
    if (rd.err[beat]) expected = ~expected;
    if (rb_beat != 3'(beat) || rb_data != expected || rb_err != rd.err[beat] ||
        rb_last != (beat == rd.row.beats - 1))
      fail($sformatf("read master routed beat %0d of read %0d wrongly", beat, rd.serial));
    if (beat == 0) rd.first_rb_cycle = cycle;
    if (beat == 1 && rd.first_rb_cycle == cycle - 1) cov_header_next_cycle++;
    if (beat == 0 && rd.err[0] && rd.row.beats > 1) cov_header_error++;
    rd.rb_beats++;
    if (rd.rb_beats == rd.row.beats) begin
      rd.rb_done         = 1;
      rd.last_rb_cycle   = cycle;
      rd.last_rb_counted = counted;
      live_reads--;
      void'(rb_side[id].pop_front());
    end
  endtask

  // RECORDS FROM THE WALKER
  function automatic bit may_serve(read_c rd, request_c request);
    return rd.first_rb_cycle < 0 || rd.first_rb_cycle > request.accept_cycle;
  endfunction

  function automatic void finish(request_c request, int outcome);
    request.state   = REQ_DONE;
    request.outcome = outcome;
    live_requests--;
    outcomes[outcome]++;
    request.bag.done++;
  endfunction

  task automatic take_pb();
    int                        key;
    request_c                  request;
    read_c                     rd;
    bit                        found;
    bit       [`VD_QHDR_W-1:0] header;
    checks++;
    key = token_of(pb_gen, pb_slot, pb_weight);
    if (!tokens.exists(key)) begin
      fail($sformatf(
           "record for slot %0d weight %0d gen %0d matches no request", pb_slot, pb_weight, pb_gen
           ));
      return;
    end
    request = tokens[key];
    if (request.state == REQ_ABORTED) begin
      leaks++;
      if (strict_abort || leaks > 2)
        fail($sformatf("record delivered for request %0d after the abort", request.id));
      return;
    end
    if (request.state != REQ_ACCEPTED) begin
      fail($sformatf("record for request %0d in state %0d", request.id, request.state));
      return;
    end
    if (pb_mode != request.mode) fail("record carries another mode");
    if (pb_fmt !== request.row.fmt || pb_frac !== request.row.frac)
      fail($sformatf(
           "request %0d got format %0d F %0d, expected %0d and %0d",
           request.id,
           pb_fmt,
           pb_frac,
           request.row.fmt,
           request.row.frac
           ));

    if (pb_cause == 8'd0) begin
      if (!reads.exists(int'(pb_data[63:32]))) begin
        fail($sformatf("data record for request %0d from no read", request.id));
        return;
      end
      rd = reads[pb_data[63:32]];
      if (rd.row != request.row) fail($sformatf("request %0d got another row", request.id));
      if (pb_beat != 3'(request.next_beat))
        fail($sformatf(
             "request %0d got beat %0d, expected %0d", request.id, pb_beat, request.next_beat));
      if (pb_data != beat_data(rd.serial, int'(pb_beat), rd.row.addr))
        fail($sformatf("request %0d beat %0d data wrong", request.id, pb_beat));
      if (int'(pb_beat) >= rd.first_err) fail("beat at or after an error beat delivered as data");
      header_checks++;
      header = row_header(rd);
      if (pb_qhdr !== header)
        fail($sformatf(
             "request %0d beat %0d header %h, expected %h of read %0d",
             request.id,
             pb_beat,
             pb_qhdr,
             header,
             rd.serial
             ));
      if (pb_beat != 0 && rd.served > 1) cov_header_merged++;
      if (pb_beat != 0 && rd.row.addr[11:0] + 64 * (int'(pb_beat) + 1) > 4096) cov_header_split++;
      if (!may_serve(rd, request))
        fail($sformatf(
             "request %0d merged into read %0d after its first beat", request.id, rd.serial));
      if (request.serial == 0) begin
        // the tracker's allocation seen by the fill model must agree with the outcomes
        if (rd.owner == null || rd.owner.accept_cycle > request.accept_cycle)
          fail($sformatf(
               "request %0d served by read %0d before its allocating request", request.id, rd.serial
               ));
        if (request.owned_read != null && request.owned_read != rd)
          fail($sformatf("allocating request %0d served by another read", request.id));
        request.serial = rd.serial;
        rd.served++;
        if (rd.served > max_fanout_seen) max_fanout_seen = rd.served;
        if (rd.served > MAX_FANOUT) fail($sformatf("read %0d serves more than 32", rd.serial));
      end else if (request.serial != rd.serial) begin
        fail($sformatf("request %0d got beats of two reads", request.id));
      end
      request.next_beat++;
      if (pb_last) begin
        if (request.next_beat != rd.row.beats) fail("data outcome before the row's last beat");
        if (rd.bad) fail($sformatf("poisoned read %0d delivered as data", rd.serial));
        if (!rd.rb_done) fail("data outcome before the read's last beat");
        else if (cfg_wdog_cycles != 0 && rd.last_rb_counted - rd.ar_counted > upper_age())
          fail($sformatf("read %0d delivered data after it must have expired", rd.serial));
        if (bound_check && request.bag.oldest_since <= rd.last_bus_cycle) begin
          bound_checks++;
          // The other port's slice can pass two beats ahead of the row's last one.
          if (cycle - rd.last_bus_cycle > MAX_FANOUT * (rd.row.beats + OTHER_PORT_BEATS) + 64)
            fail($sformatf(
                 "oldest bag's outcome %0d cycles after the last beat", cycle - rd.last_bus_cycle));
        end
        finish(request, OUT_DATA);
      end else if (request.next_beat >= rd.row.beats) begin
        fail("last beat without pb_last");
      end
    end else if (pb_cause == CAUSE_ROW_ERR) begin
      if (!pb_last) fail("flagged record without pb_last");
      found = 0;
      if (request.serial != 0) begin
        rd    = reads[request.serial];
        found = rd.bad && rd.rb_done;
      end else begin
        for (int i = 0; i < row_reads_of(request.row); i++) begin
          rd = reads_of_row[request.row.index][i];
          if (rd.bad && rd.rb_done && may_serve(
                  rd, request
              ) && (cfg_wdog_cycles == 0 || rd.last_rb_counted - rd.ar_counted <= upper_age()))
            found = 1;
        end
      end
      if (!found) fail($sformatf("ROW_ERR for request %0d with no poisoned read", request.id));
      finish(request, OUT_ERR);
    end else if (pb_cause == CAUSE_TIMEOUT) begin
      if (!pb_last) fail("timeout record without pb_last");
      found = 0;
      if (cfg_wdog_cycles == 0) begin
        fail("timeout with the watchdog off");
      end else if (request.serial != 0) begin
        rd    = reads[request.serial];
        found = counted - rd.ar_counted >= longint'(cfg_wdog_cycles);
      end else begin
        for (int i = 0; i < row_reads_of(request.row); i++) begin
          rd = reads_of_row[request.row.index][i];
          if (may_serve(rd, request) && counted - rd.ar_counted >= longint'(cfg_wdog_cycles))
            found = 1;
        end
      end
      if (!found) fail($sformatf("ROW_TIMEOUT for request %0d before the watchdog", request.id));
      finish(request, OUT_TIMEOUT);
    end else begin
      fail($sformatf("record with cause %h", pb_cause));
    end
  endtask

  // FILL TAP
  // Expected record: a beat the walker takes for an entry whose allocating request asked for a
  // fill in the current epoch, neither stale nor expired, outside the abort cycle.
  task automatic check_fill();
    int                        id;
    int                        beat;
    read_c                     rd;
    bit                        expected;
    bit    [`VD_ROWDATA_W-1:0] data;
    id = int'(rb_entry);
    expected = 0;
    if (rb_valid && rb_ready && id < NUM_READS && rb_side[id].size() != 0) begin
      expected = entry_fill[id] && !entry_expired[id] && !abort;
      if (entry_cleared[id]) cov_fill_cleared++;
    end
    checks++;
    if (fb_valid !== expected) begin
      fail($sformatf("fill record %b for entry %0d, expected %b", fb_valid, id, expected));
      return;
    end
    if (!fb_valid) return;
    rd   = rb_side[id][0];
    beat = rd.rb_beats;
    data = beat_data(rd.serial, beat, rd.row.addr);
    if (rd.err[beat]) data = ~data;
    fill_records++;
    if (fb_entry != rb_entry || int'(fb_beat) != beat || fb_data != data ||
        fb_err != rd.err[beat] || fb_last != (beat == rd.row.beats - 1))
      fail($sformatf("fill record of read %0d beat %0d differs from the beat", rd.serial, beat));
    if (entry_fb_next[id] != beat)
      fail($sformatf("fill record of beat %0d, expected beat %0d", beat, entry_fb_next[id]));
    if (fb_fctx != entry_owner[id].fctx)
      fail($sformatf(
           "fill record of entry %0d carries context %h, expected %h of request %0d",
           id,
           fb_fctx,
           entry_owner[id].fctx,
           entry_owner[id].id
           ));
    if (rd.owner != entry_owner[id]) fail("fill record for a read of another allocation");
    entry_fb_next[id] = beat + 1;
    if (fb_last) begin
      fill_rows++;
      if (rd.row.addr[11:0] + 64 * rd.row.beats > 4096) cov_fill_split++;
    end
  endtask

  task automatic check_expiry();
    int id;
    if (fx_valid) begin
      id = int'(fx_entry);
      checks++;
      if (!evt_expire) fail("fill expiry without an expiry");
      if (id >= NUM_READS || !entry_fill[id] || entry_expired[id])
        fail($sformatf("fill expiry for entry %0d that does not fill", id));
      else entry_expired[id] = 1;
      fill_expiries++;
    end else if (evt_expire) begin
      id = int'(u_mshr.expire_entry);
      if (entry_fill[id] && !entry_expired[id])
        fail($sformatf("entry %0d expired with its fill flag set and no fill expiry", id));
    end
  endtask

  // Requests are taken before this runs, so an epoch change in this cycle is already counted.
  task automatic observe_alloc();
    int       id;
    int       key;
    request_c request;
    if (!(u_mshr.alloc || u_mshr.append)) return;
    key = token_of(u_mshr.s2_gen, u_mshr.s2_slot, u_mshr.s2_weight);
    if (!tokens.exists(key)) begin
      fail("tracker allocated or merged a request the model does not know");
      return;
    end
    request = tokens[key];
    if (u_mshr.append) begin
      if (request.fill) cov_merge_fill++;
      return;
    end
    id                = int'(u_mshr.target);
    entry_owner[id]   = request;
    entry_fill[id]    = request.fill && request.epoch_count == epoch_count;
    entry_expired[id] = 0;
    entry_cleared[id] = 0;
    entry_fb_next[id] = 0;
    if (entry_fill[id]) fill_allocs++;
  endtask

  function automatic void take_epoch(request_c request);
    if (request.epoch != tracker_epoch) begin
      tracker_epoch = request.epoch;
      epoch_count++;
      epoch_changes++;
      for (int id = 0; id < NUM_READS; id++) begin
        if (entry_fill[id]) entry_cleared[id] = 1;
        entry_fill[id] = 0;
      end
    end
    request.epoch_count = epoch_count;
  endfunction

  // ABORT
  task automatic take_abort();
    foreach (tokens[key]) begin
      if (tokens[key].state == REQ_ACCEPTED || tokens[key].state == REQ_QUEUED) begin
        tokens[key].state = REQ_ABORTED;
      end
    end
    send_q.delete();
    bags.delete();
    live_requests = 0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) slot_busy[slot] = 0;
    for (int id = 0; id < NUM_READS; id++) entry_fill[id] = 0;
    gen++;
    aborts++;
    leaks              = 0;
    abort_cycle        = cycle;
    ars_after_abort[0] = 0;
    ars_after_abort[1] = 0;
  endtask

  always @(posedge clk) begin
    abort <= rst_n && abort_request;
  end

  // MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      bit pause_now;
      cycle++;

      // The watchdog stops only while a beat waits and neither port takes one.
      pause_now = (rvalid[0] && !rready[0] || rvalid[1] && !rready[1]) &&
          !(rvalid[0] && rready[0]) && !(rvalid[1] && rready[1]);
      if (!pause_now) counted++;

      // idle is registered, so it reflects the state left by the edge before the last one
      checks++;
      if (idle && (reads_history[1] != 0 || live_history[1] != 0))
        fail("idle with work outstanding");
      live_history[1]  = live_history[0];
      reads_history[1] = reads_history[0];

      // The read master registers its port events for one cycle.
      if (row_pause !== pause_last) fail("row_pause wrong");

      // records first: one accepted in the abort cycle is a normal outcome
      if (pb_valid && pb_ready) take_pb();
      if (pb_valid && !pb_ready && second_pass) cov_int4_hold++;
      if (!pb_valid || pb_ready) second_pass = 0;
      for (int port = 0; port < 2; port++) begin
        if (arvalid[port] && arready[port]) take_ar(port);
        if (rvalid[port] && rready[port]) take_r(port);
      end
      check_fill();
      check_expiry();
      if (rb_valid && rb_ready) take_rb();
      if (mq_valid && mq_ready) begin
        take_epoch(send_q[0]);
        send_q[0].state        = REQ_ACCEPTED;
        send_q[0].accept_cycle = cycle;
        void'(send_q.pop_front());
        accepted++;
        live_requests++;
        mq_taken = 1;
      end
      observe_alloc();
      if (evt_merge) merges++;
      if (evt_expire) begin
        expiries++;
        if (rb_side[u_mshr.expire_entry].size() != 0)
          port_expiries[rb_side[u_mshr.expire_entry][0].port]++;
      end
      for (int port = 0; port < 2; port++) begin
        if (evt_row_ar[port] !== port_ar_last[port]) fail($sformatf("evt_row_ar%0d wrong", port));
        if (evt_row_beat[port] !== port_beat_last[port])
          fail($sformatf("evt_row_beat%0d wrong", port));
        if (evt_row_hold[port] !== port_hold_last[port])
          fail($sformatf("evt_row_hold%0d wrong", port));
        port_hold_last[port] = rvalid[port] && !rready[port];
        port_ar_last[port]   = arvalid[port] && arready[port];
        port_beat_last[port] = rvalid[port] && rready[port];
      end
      pause_last = pause_now;
      if (ROW_PORTS == 1 && (arvalid[1] || rready[1])) fail("port 1 active in a one-port build");
      if (abort) take_abort();

      live_history[0]  = live_requests;
      reads_history[0] = live_reads;

      if (ar_start0 && ar_start1) begin
        cov_both_start++;
        if (hold_entry(ar_start0_entry) && hold_entry(ar_start1_entry)) cov_both_start_lost++;
      end
      if (wd_valid && wd_ready) cov_withdraw++;
      if (bandwidth_window) begin
        bandwidth_cycles++;
        if (rvalid[0] && rready[0] || rvalid[1] && rready[1]) r_busy++;
        if (ar_valid && !ar_ready) queue_waits++;
      end

      // white-box race coverage, counted only
      if (u_mshr.u_cam.s2_valid_reg && u_mshr.u_cam.still_open && u_mshr.u_cam.closing)
        cov_first_beat_race++;
      if (u_mshr.append && u_mshr.expire_valid && u_mshr.target == u_mshr.expire_entry)
        cov_expiry_merge++;
      if (abort && u_mshr.u_cam.s2_valid_reg && u_mshr.u_cam.hit) cov_abort_merge++;
      if (abort && u_mshr.u_walk.read_valid_reg && !u_mshr.u_walk.out_ready) cov_abort_stalled++;
      if (u_mshr.u_expire.enable_reg && u_mshr.u_expire.due && u_mshr.u_expire.racing)
        cov_expiry_race++;
      if (u_mshr.append && u_mshr.fanout_reg[u_mshr.target] == MAX_FANOUT - 1) cov_fanout_close++;
      if (u_mshr.u_cam.s2_valid_reg && !u_mshr.u_cam.is_oldest && !u_mshr.u_cam.hit &&
          u_mshr.free_entry_count <= RESERVE && u_mshr.free_entry_count != 0)
        cov_entry_reserve++;
      if (u_mshr.u_cam.s2_valid_reg && !u_mshr.u_cam.is_oldest && u_mshr.u_cam.hit &&
          u_mshr.free_node_count <= RESERVE && u_mshr.free_node_count != 0)
        cov_node_reserve++;
      if (u_mshr.ar_drop) cov_stale_drop++;
      if (u_mshr.ar_cancel_reg) cov_ar_cancel++;
    end else begin
      pause_last = 0;
      for (int port = 0; port < 2; port++) begin
        port_hold_last[port] = 0;
        port_ar_last[port]   = 0;
        port_beat_last[port] = 0;
      end
    end
  end

  // Arbiter and queue coverage, from the read master's own flags
  generate
    if (ROW_PORTS == 2) begin : g_two_ports
      always @(posedge clk) begin
        if (rst_n) begin
          if (rb_load && u_axi_rd.beat0_valid && u_axi_rd.g_port1.take1) cov_port_held[0]++;
          if (rb_load && u_axi_rd.g_port1.beat1_valid && !u_axi_rd.g_port1.take1)
            cov_port_held[1]++;
          if (!u_axi_rd.u_port0.g_queue.queue_ready) cov_queue_full[0]++;
          if (!u_axi_rd.g_port1.u_port1.g_queue.queue_ready) cov_queue_full[1]++;
          if (u_axi_rd.wd0_valid && u_axi_rd.g_port1.wd1_valid) cov_withdraw_both++;
          if (ar_valid && !ar_ready && (ar_port ? u_axi_rd.u_port0.g_queue.queue_ready :
                                        u_axi_rd.g_port1.u_port1.g_queue.queue_ready))
            cov_queue_blocks_other++;
          queues_full <= !u_axi_rd.u_port0.g_queue.queue_ready &&
              !u_axi_rd.g_port1.u_port1.g_queue.queue_ready;
        end
        port1_sva_failures = u_axi_rd.g_port1.u_port1.u_axi_rd_port_sva.failures;
      end
    end
  endgenerate

  // DRIVERS
  always @(negedge clk) begin
    if (!rst_n) begin
      for (int port = 0; port < 2; port++) begin
        arready[port]      = 0;
        rvalid[port]       = 0;
        r_presenting[port] = 0;
        last_r_cycle[port] = -2;
      end
      mq_valid    = 0;
      mq_fill     = 0;
      mq_fctx     = 0;
      mq_epoch    = 0;
      pb_ready    = 0;
      second_pass = 0;
      mq_taken    = 0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        arready[port] = !ar_hold[port] && $urandom_range(99, 0) < ar_ready_pct;
        drive_r(port);
      end
      pb_ready = $urandom_range(99, 0) < pb_ready_pct;
      if (int4_passes && pb_valid && pb_fmt[`VD_FMT_NIBBLE] && pb_cause == 8'd0 && !second_pass)
      begin
        pb_ready    = 0;
        second_pass = 1;
      end

      if (!mq_valid || mq_taken) begin
        mq_valid = 0;
        if (send_q.size() != 0 && $urandom_range(99, 0) < mq_pct) begin
          mq_valid  = 1;
          mq_slot   = send_q[0].slot;
          mq_gen    = send_q[0].gen;
          mq_bank   = send_q[0].row.bank;
          mq_table  = send_q[0].row.table_id;
          mq_row    = send_q[0].row.row;
          mq_addr   = send_q[0].row.addr;
          mq_port   = send_q[0].row.port;
          mq_beats  = 4'(send_q[0].row.beats);
          mq_weight = send_q[0].weight;
          mq_mode   = send_q[0].mode;
          mq_fmt    = send_q[0].row.fmt;
          mq_frac   = send_q[0].row.frac;
          mq_fill   = send_q[0].fill;
          mq_fctx   = send_q[0].fctx;
          mq_epoch  = send_q[0].epoch;
        end
      end
      if (send_q.size() == 0) mq_valid = 0;
      mq_taken = 0;

      // bags retire in order once every item has its outcome
      while (bags.size() != 0 && bags[0].done == bags[0].size) begin
        slot_busy[bags[0].slot] = 0;
        void'(bags.pop_front());
        if (bags.size() != 0) bags[0].oldest_since = cycle;
      end
      if (oldest_override) begin
        oldest_valid = oldest_override_valid;
        oldest_slot  = oldest_override_slot;
      end else begin
        oldest_valid = bags.size() != 0;
        oldest_slot  = (bags.size() != 0) ? bags[0].slot : 6'($urandom_range(63, 0));
      end
    end
  end

  // SEQUENCES
  task automatic set_defaults();
    ar_ready_pct    = 80;
    ar_hold[0]      = 0;
    ar_hold[1]      = 0;
    rate_cap[0]     = 0;
    rate_cap[1]     = 0;
    port1_pct       = 50;
    r_gap_pct       = 10;
    lat_min         = 10;
    lat_max         = 60;
    late_pct        = 0;
    late_min        = 0;
    late_max        = 0;
    err_read_pct    = 0;
    freeze          = 0;
    pb_ready_pct    = 85;
    mq_pct          = 80;
    hot_pct         = 30;
    split_pct       = 20;
    beats_max       = 4;
    beats_min       = 1;
    abort_per_mille = 0;
    bound_check     = 0;
    strict_abort    = 0;
    oldest_override = 0;
    fill_pct        = 50;
    epoch_pct       = 3;
    int4_passes     = 0;
  endtask

  // Sequences act between the monitor at the rising edge and the drivers at the falling edge.
  task automatic step();
    @(posedge clk);
    #2;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) step();
  endtask

  // The abort comes from a register, as it does from the command processor.
  task automatic pulse_abort();
    abort_request = 1;
    step();
    abort_request = 0;
    step();
  endtask

  // Wait until every live request has its outcome, every read has drained and the tracker is idle.
  task automatic drain(string phase);
    longint start;
    start = cycle;
    while (open_requests() != 0 || reads_in_flight() != 0 || bags.size() != 0) begin
      step();
      if (cycle - start > 400_000) begin
        fail($sformatf(
             "%s: did not drain (%0d open, %0d reads)", phase, open_requests(), reads_in_flight()));
        return;
      end
    end
    start = cycle;
    while (!idle) begin
      step();
      if (cycle - start > 100) begin
        fail($sformatf("%s: not idle after draining", phase));
        return;
      end
    end
  endtask

  // After an abort: wait for idle within the bound once the last response is in, then forget
  // the aborted requests.
  task automatic settle_abort(string phase);
    longint start;
    start = cycle;
    while (!idle) begin
      step();
      if (reads_in_flight() == 0 && cycle - last_bus_beat_cycle > ABORT_IDLE_LIMIT) begin
        fail($sformatf("%s: not idle %0d cycles after the last response", phase, ABORT_IDLE_LIMIT));
        return;
      end
      if (cycle - start > 400_000) begin
        fail($sformatf("%s: never idle after the abort", phase));
        return;
      end
    end

    // Each port's address slice holds two bursts and its split register a third, which AXI does
    // not let the engine take back. Reads behind them are withdrawn.
    for (int port = 0; port < 2; port++) begin
      if (ars_after_abort[port] > ABORT_ARS)
        fail($sformatf(
             "%s: %0d row ARs on port %0d from the abort on", phase, ars_after_abort[port], port));
    end
    begin
      int stale_keys[$];
      foreach (tokens[key]) begin
        if (tokens[key].state == REQ_ABORTED) stale_keys.push_back(key);
      end
      foreach (stale_keys[i]) tokens.delete(stale_keys[i]);
    end
    abort_cycle = -1;
  endtask

  // Random bags until the given number is issued, with aborts at the abort rate.
  task automatic run_bags(string phase, int count, int items_max);
    int   slot;
    row_c item_rows      [$];
    int   items;
    int   merges_start;
    int   reads_start;
    int   accepted_start;
    int   aborts_start;
    merges_start   = merges;
    reads_start    = row_reads;
    accepted_start = accepted;
    aborts_start   = aborts;
    for (int bag = 0; bag < count; bag++) begin
      slot = -1;
      while (slot < 0 || open_requests() > 6 * NUM_READS) begin
        step();
        slot = free_slot();
        if (abort_per_mille != 0 && $urandom_range(999, 0) < abort_per_mille) begin
          pulse_abort();
          settle_abort(phase);
        end
      end
      items = $urandom_range(items_max, 1);
      item_rows.delete();
      for (int i = 0; i < items; i++) item_rows.push_back(pick_row());
      void'(add_bag(slot, item_rows));
    end
    drain(phase);
    if (aborts == aborts_start) begin
      checks++;
      if (merges - merges_start != (accepted - accepted_start) - (row_reads - reads_start))
        fail($sformatf(
             "%s: %0d merges counted for %0d requests and %0d reads",
             phase,
             merges - merges_start,
             accepted - accepted_start,
             row_reads - reads_start
             ));
    end
    $display("%s: %0d requests, %0d reads, %0d merges, outcomes %0d/%0d/%0d, aborts %0d", phase,
             accepted - accepted_start, row_reads - reads_start, merges - merges_start,
             outcomes[OUT_DATA], outcomes[OUT_ERR], outcomes[OUT_TIMEOUT], aborts - aborts_start);
  endtask

  // Wait for the AR of a held row and return its read.
  task automatic wait_read(row_c row, int count, output read_c rd);
    longint start;
    start = cycle;
    while (row_reads_of(
        row
    ) < count) begin
      step();
      if (cycle - start > 10_000) begin
        fail("held read never issued");
        rd = null;
        return;
      end
    end
    rd = reads_of_row[row.index][count-1];
  endtask

  task automatic wait_accepted(int limit);
    longint start;
    start = cycle;
    while (send_q.size() != 0 && cycle - start < longint'(limit)) step();
  endtask

  function automatic void release_row(row_c row, longint when);
    hold_rows.delete(row.index);
    for (int i = 0; i < row_reads_of(row); i++) begin
      if (reads_of_row[row.index][i].latency == HOLD)
        release_read(reads_of_row[row.index][i], when);
    end
  endfunction

  // DIRECTED CASES
  task automatic directed_fanout();
    row_c row;
    row_c one[$];
    int first_read;
    set_defaults();
    pb_ready_pct = 100;
    row = new_row(2, 0);
    hold_rows[row.index] = 1;
    one.push_back(row);
    first_read = row_reads_of(row);
    for (int slot = 0; slot < NUM_SLOTS; slot++) void'(add_bag(slot, one));

    // a small tracker runs out of unreserved nodes before taking all 64
    wait_accepted(1000);
    wait_cycles(50);
    release_row(row, cycle + 5);
    drain("fanout");
    checks++;
    if (NUM_READS >= 36 && row_reads_of(row) - first_read != 2)
      fail($sformatf(
           "64 requests of one row took %0d reads, expected 2", row_reads_of(row) - first_read));
    if (row_reads_of(row) - first_read < 2) fail("fan-out cap not applied");
    $display("fanout: 64 requests in %0d reads, largest fan-out %0d", row_reads_of(row
             ) - first_read, max_fanout_seen);
  endtask

  // A second request reaches stage 2 around the cycle the first beat is taken.
  task automatic directed_first_beat();
    row_c  row;
    row_c  one[$];
    read_c rd;
    int    slot;
    set_defaults();
    pb_ready_pct = 100;
    mq_pct       = 100;
    r_gap_pct    = 0;
    ar_ready_pct = 100;
    for (int offset = -3; offset <= 5; offset++) begin
      row = new_row(2, 0);
      hold_rows[row.index] = 1;
      one.delete();
      one.push_back(row);
      void'(add_bag(free_slot(), one));
      wait_read(row, 1, rd);
      hold_rows.delete(row.index);
      wait_cycles(5);
      slot = free_slot();

      // the request is presented at the next negedge and taken at the following edge
      release_read(rd, cycle + 1 + longint'(offset));
      void'(add_bag(slot, one));
      drain("first beat");
    end
  endtask

  task automatic directed_error_merged();
    row_c row;
    row_c one [$];
    set_defaults();
    row = new_row(3, 0);
    hold_rows[row.index] = 1;
    bad_rows[row.index] = 1;
    one.push_back(row);
    for (int i = 0; i < 10; i++) void'(add_bag(free_slot(), one));
    wait_accepted(100_000);
    wait_cycles(20);
    release_row(row, cycle + 2);
    drain("error merged");
    bad_rows.delete(row.index);
    checks++;
    if (row_reads_of(row) != 1) fail($sformatf("held row took %0d reads", row_reads_of(row)));
  endtask

  // Requests land in stage 2 in the cycles around the expiry walk's visit.
  task automatic directed_expiry();
    row_c  row;
    row_c  one[$];
    read_c rd;
    int    target;
    set_defaults();
    pb_ready_pct    = 100;
    mq_pct          = 100;
    cfg_wdog_cycles = 64;
    for (int round = 0; round < 4; round++) begin
      row = new_row(1, 0);
      hold_rows[row.index] = 1;
      one.delete();
      one.push_back(row);
      void'(add_bag(free_slot(), one));
      wait_read(row, 1, rd);
      hold_rows.delete(row.index);

      // the age restarts in the cycle after the AR handshake
      step();

      // once the entry is due, wait for the walk to come near it
      while (u_mshr.u_expire.age_reg[rd.id] != 9) step();
      target = (rd.id + NUM_READS - 4 + round) % NUM_READS;
      while (int'(u_mshr.u_expire.scan_reg) != target) step();
      for (int i = 0; i < 5; i++) void'(add_bag(free_slot(), one));
      wait_accepted(100_000);
      wait_cycles(300);
      release_row(row, cycle + 10);
      drain("expiry merge");
    end
    cfg_wdog_cycles = 32'd100000;
  endtask

  // The last beat of a read arrives around the cycle the walk would expire it.
  task automatic directed_expiry_race();
    row_c  row;
    row_c  one[$];
    read_c rd;
    int    lead;
    set_defaults();
    pb_ready_pct    = 100;
    r_gap_pct       = 0;
    ar_ready_pct    = 100;
    cfg_wdog_cycles = 64;
    for (int offset = 0; offset < 6; offset++) begin
      row = new_row(1, 0);
      hold_rows[row.index] = 1;
      one.delete();
      one.push_back(row);
      void'(add_bag(free_slot(), one));
      wait_read(row, 1, rd);
      step();
      while (u_mshr.u_expire.age_reg[rd.id] != 9) step();

      // the beat is taken on the bus one cycle after it is offered, passes the port slice and
      // reaches the walker two cycles later
      lead = 4 - offset;
      while (int'(u_mshr.u_expire.scan_reg) != (rd.id + NUM_READS - lead) % NUM_READS) step();
      release_read(rd, cycle);
      drain("expiry race");
    end
    cfg_wdog_cycles = 32'd100000;
  endtask

  task automatic directed_abort_merge();
    row_c  row;
    row_c  one [$];
    read_c rd;
    set_defaults();
    mq_pct = 100;
    for (int offset = 0; offset < 5; offset++) begin
      row = new_row(2, 0);
      hold_rows[row.index] = 1;
      one.delete();
      one.push_back(row);
      void'(add_bag(free_slot(), one));
      wait_read(row, 1, rd);
      wait_cycles(3);
      void'(add_bag(free_slot(), one));
      wait_cycles(offset);
      pulse_abort();
      release_row(row, cycle + 30);
      settle_abort("abort merge");
    end
  endtask

  // An abort while the pool holds the walker back with records queued.
  task automatic directed_abort_stalled();
    row_c row;
    row_c one [$];
    set_defaults();
    pb_ready_pct = 0;
    row = new_row(2, 0);
    hold_rows[row.index] = 1;
    one.push_back(row);
    for (int i = 0; i < 12; i++) void'(add_bag(free_slot(), one));
    wait_accepted(1000);
    release_row(row, cycle + 2);
    while (!(u_mshr.u_walk.read_valid_reg && !u_mshr.u_walk.out_ready)) step();
    wait_cycles(3);
    pulse_abort();
    pb_ready_pct = 100;
    settle_abort("abort stalled");
    checks++;
    if (leaks > 2) fail("more than the queued records came out after the abort");
  endtask

  // Younger bags may not take the last entries.
  task automatic directed_reserve_entries();
    row_c rows_list   [$];
    row_c one         [$];
    bag_c first;
    int   younger;
    int   reads_start;
    set_defaults();
    ar_ready_pct = 100;
    mq_pct       = 100;
    reads_start  = row_reads;
    one.delete();
    one.push_back(new_row(1, 0));
    hold_rows[one[0].index] = 1;
    rows_list.push_back(one[0]);
    first   = add_bag(free_slot(), one);

    // younger bags of distinct rows, one request more than the unreserved entries left
    younger = NUM_READS - RESERVE;
    while (younger > 0) begin
      row_c many[$];
      for (int i = 0; i < MAX_FANOUT && younger > 0; i++, younger--) begin
        many.push_back(new_row(1, 0));
        hold_rows[many[i].index] = 1;
        rows_list.push_back(many[i]);
      end
      void'(add_bag(free_slot(), many));
    end
    wait_cycles(4 * NUM_READS + 100);
    checks++;
    if (row_reads - reads_start != NUM_READS - RESERVE)
      fail($sformatf("bags took %0d entries with %0d reserved", row_reads - reads_start, RESERVE));
    // the blocked request's bag becomes the oldest and may take a reserved entry
    oldest_override       = 1;
    oldest_override_valid = 1;
    oldest_override_slot  = bags[bags.size()-1].slot;
    wait_cycles(50);
    checks++;
    if (row_reads - reads_start != NUM_READS - RESERVE + 1)
      fail("oldest bag could not take a reserved entry");
    oldest_override = 0;
    foreach (rows_list[i]) release_row(rows_list[i], cycle + 10 + longint'(i));
    drain("entry reserve");
  endtask

  // Younger bags may not take the last nodes.
  task automatic directed_reserve_nodes();
    row_c row;
    row_c one[$];
    int accepted_start;
    int limit;
    set_defaults();
    ar_ready_pct         = 100;
    mq_pct               = 100;
    row                  = new_row(1, 0);
    hold_rows[row.index] = 1;
    one.push_back(row);
    accepted_start = accepted;
    limit = 2 * NUM_READS - RESERVE;

    // the first bag is the oldest, younger bags of 32 items follow until they must block
    void'(add_bag(free_slot(), one));
    for (int total = 1; total < limit + 2 * PIPE_REQUESTS; total += MAX_FANOUT) begin
      row_c many[$];
      for (int i = 0; i < MAX_FANOUT; i++) many.push_back(row);
      void'(add_bag(free_slot(), many));
    end
    wait_cycles(4 * limit + 100);
    checks++;
    if (accepted - accepted_start > limit + PIPE_REQUESTS)
      fail($sformatf(
           "younger requests took %0d nodes with %0d reserved",
           accepted - accepted_start - PIPE_REQUESTS,
           RESERVE
           ));
    if (accepted - accepted_start < limit)
      fail($sformatf("only %0d requests merged before the reserve", accepted - accepted_start));
    release_row(row, cycle + 10);
    drain("node reserve");
  endtask

  // Every entry outstanding when the abort comes, responses long after.
  task automatic directed_abort_full();
    row_c  rows_list[$];
    row_c  item_rows[$];
    read_c rd;
    set_defaults();
    ar_ready_pct = 100;
    mq_pct       = 100;
    strict_abort = 1;
    for (int i = 0; i < NUM_READS; i++) begin
      rows_list.push_back(new_row($urandom_range(4, 1), i % 3 == 0));
      hold_rows[rows_list[i].index] = 1;
      item_rows.push_back(rows_list[i]);
    end

    // one bag, so every request is the oldest bag's and may use the reserve
    void'(add_bag(free_slot(), item_rows));
    wait_accepted(100_000);
    for (int i = 0; i < NUM_READS; i++) wait_read(rows_list[i], 1, rd);
    wait_cycles(20);
    pulse_abort();
    wait_cycles(300);
    checks++;
    if (idle) fail("idle with every entry waiting for its response");
    foreach (rows_list[i]) release_row(rows_list[i], cycle + 20 + 37 * i);
    settle_abort("abort full");
    strict_abort = 0;
  endtask

  // An epoch change while a fill read waits for its data, then one in the middle of a row.
  task automatic directed_fill_epoch();
    row_c held;
    row_c other;
    row_c one[$];
    read_c rd;
    set_defaults();
    fill_pct              = 100;
    epoch_pct             = 0;
    pb_ready_pct          = 100;
    held                  = new_row(4, 0);
    hold_rows[held.index] = 1;
    one.push_back(held);
    void'(add_bag(free_slot(), one));
    wait_read(held, 1, rd);
    send_epoch = !send_epoch;
    other      = new_row(2, 0);
    one.delete();
    one.push_back(other);
    void'(add_bag(free_slot(), one));
    wait_accepted(1000);
    wait_cycles(20);
    release_row(held, cycle + 5);
    drain("fill epoch");

    r_gap_pct             = 80;
    held                  = new_row(8, 0);
    hold_rows[held.index] = 1;
    one.delete();
    one.push_back(held);
    void'(add_bag(free_slot(), one));
    wait_read(held, 1, rd);
    release_row(held, cycle + 2);
    while (rd.rb_beats < 3) step();
    send_epoch = !send_epoch;
    one.delete();
    one.push_back(new_row(1, 0));
    void'(add_bag(free_slot(), one));
    drain("fill epoch mid-row");
  endtask

  // Headers with the next beat one cycle behind the first, merged reads, split rows, an error
  // on the header beat and the pool's two passes over INT4 beats.
  task automatic directed_header();
    row_c  row;
    row_c  one [$];
    read_c rd;
    set_defaults();
    pb_ready_pct = 100;
    r_gap_pct    = 0;
    ar_ready_pct = 100;
    mq_pct       = 100;
    for (int i = 0; i < 8; i++) begin
      one.delete();
      one.push_back(new_row((i % 2 == 0) ? 8 : 3, i >= 4));
      void'(add_bag(free_slot(), one));
      drain("header next cycle");
    end

    for (int i = 0; i < 4; i++) begin
      row = new_row(4, i % 2 == 1);
      hold_rows[row.index] = 1;
      one.delete();
      one.push_back(row);
      for (int bag = 0; bag < 6; bag++) void'(add_bag(free_slot(), one));
      wait_accepted(1000);
      wait_cycles(20);
      release_row(row, cycle + 2);
      drain("header merged");
    end

    // The entry of the poisoned read is used again by the next read of the row.
    row = new_row(3, 0);
    hold_rows[row.index] = 1;
    bad_first_rows[row.index] = 1;
    one.delete();
    one.push_back(row);
    for (int bag = 0; bag < 3; bag++) void'(add_bag(free_slot(), one));
    wait_read(row, 1, rd);
    wait_cycles(10);
    release_row(row, cycle + 2);
    drain("header error");
    bad_first_rows.delete(row.index);
    for (int bag = 0; bag < 3; bag++) void'(add_bag(free_slot(), one));
    drain("header after error");

    int4_passes = 1;
    hot.delete();
    for (int i = 0; i < 4; i++) hot.push_back(new_row($urandom_range(8, 2), i % 2 == 0));
    hot_pct = 60;
    run_bags("header int4", 30, 12);
    int4_passes = 0;
    hot.delete();
  endtask

  // Wait for the given requests' outcomes, or fail after the limit.
  task automatic wait_done(request_c requests[$], int limit, string phase);
    longint start;
    bit     open;
    start = cycle;
    do begin
      open = 0;
      foreach (requests[i]) if (requests[i].state != REQ_DONE) open = 1;
      if (open) step();
      if (cycle - start > longint'(limit)) begin
        fail($sformatf("%s: outcomes missing after %0d cycles", phase, limit));
        return;
      end
    end while (open);
  endtask

  // Both ports accept a row's first burst in the same cycle, and neither read ever answers on
  // its own: each must expire on its own port's start.
  task automatic directed_both_start();
    row_c     lost   [2];
    row_c     one    [$];
    request_c waiting[$];
    longint   start;
    set_defaults();
    pb_ready_pct    = 100;
    mq_pct          = 100;
    ar_ready_pct    = 100;
    r_gap_pct       = 0;
    cfg_wdog_cycles = 64;
    for (int round = 0; round < 4; round++) begin
      ar_hold[0] = 1;
      ar_hold[1] = 1;
      waiting.delete();
      for (int port = 0; port < 2; port++) begin
        lost[port] = new_row_on(port, 1 + round, round % 2 == 1);
        hold_rows[lost[port].index] = 1;
        one.delete();
        one.push_back(lost[port]);
        void'(add_bag(free_slot(), one));
        waiting.push_back(send_q[send_q.size()-1]);
      end
      start = cycle;
      while (!(arvalid[0] && (arvalid[1] || ROW_PORTS == 1)) && cycle - start < 1000) step();
      ar_hold[0] = 0;
      ar_hold[1] = 0;
      wait_done(waiting, 20_000, "both start");
      foreach (waiting[i]) begin
        checks++;
        if (waiting[i].outcome != OUT_TIMEOUT)
          fail($sformatf("lost read of port %0d ended with outcome %0d", i, waiting[i].outcome));
      end

      // The memory answers at last, and the expired entries drain their beats.
      release_row(lost[0], cycle + 5);
      release_row(lost[1], cycle + 5);
      drain("both start");
    end
    cfg_wdog_cycles = 32'd100000;
  endtask

  // An abort with both ports' AR queues and AR slices full behind ARREADY low. Each port still
  // issues what its slice holds, and every queued read is withdrawn and freed.
  task automatic directed_abort_queues();
    row_c   item_rows [$];
    int     withdrawn;
    longint start;
    set_defaults();
    mq_pct       = 100;
    pb_ready_pct = 100;
    ar_ready_pct = 100;
    strict_abort = 1;
    for (int round = 0; round < 2; round++) begin
      ar_hold[0] = 1;
      ar_hold[1] = 1;
      item_rows.delete();
      for (int i = 0; i < 20; i++) item_rows.push_back(new_row_on(i % 2, 1 + i % 2, round == 1));
      void'(add_bag(free_slot(), item_rows));
      start = cycle;
      while (!queues_full && cycle - start < 2000) step();
      checks++;
      if (!queues_full) fail("abort queues: the port queues never filled");
      wait_cycles(5);
      withdrawn = cov_withdraw;
      pulse_abort();
      wait_cycles(3);
      ar_hold[0] = 0;
      ar_hold[1] = 0;
      settle_abort("abort queues");
      checks++;
      if (cov_withdraw - withdrawn != 8)
        fail($sformatf(
             "abort queues: %0d reads withdrawn, expected both full queues of 4",
             cov_withdraw - withdrawn
             ));
      if (round == 0 && (ars_after_abort[0] != 2 || ars_after_abort[1] != 2))
        fail($sformatf(
             "abort queues: %0d and %0d ARs after the abort, expected each slice's 2",
             ars_after_abort[0],
             ars_after_abort[1]
             ));
    end
    strict_abort = 0;
  endtask

  // Reads issue in order: with port 0 taking no AR, a read for port 1 waits behind the reads
  // for port 0 that its full queue holds back.
  task automatic directed_in_order();
    row_c item_rows[$];
    row_c late;
    int port1_start;
    set_defaults();
    mq_pct       = 100;
    pb_ready_pct = 100;
    ar_ready_pct = 100;
    ar_hold[0]   = 1;
    for (int i = 0; i < 8; i++) item_rows.push_back(new_row_on(0, 1, 0));
    late = new_row_on(1, 1, 0);
    item_rows.push_back(late);
    port1_start = port_reads[1];
    void'(add_bag(free_slot(), item_rows));
    wait_cycles(300);
    checks++;
    if (port_reads[1] != port1_start) fail("in order: a read for port 1 passed reads for port 0");
    ar_hold[0] = 0;
    drain("in order");
    checks++;
    if (row_reads_of(late) != 1) fail("in order: the read for port 1 never issued");
  endtask

  // RANDOM PHASES
  task automatic random_phases(int scale);
    set_defaults();
    hot.delete();
    for (int i = 0; i < 6; i++) hot.push_back(new_row($urandom_range(4, 1), i == 0));

    // clean reads with the pool always ready, checking the oldest-bag bound
    pb_ready_pct = 100;
    bound_check  = 1;
    run_bags("clean", 40 * scale, 24);
    bound_check = 0;

    // errors, splits, jitter and backpressure everywhere
    set_defaults();
    err_read_pct = 15;
    split_pct    = 40;
    beats_max    = 8;
    pb_ready_pct = 60;
    r_gap_pct    = 30;
    ar_ready_pct = 50;
    lat_min      = 1;
    lat_max      = 200;
    run_bags("errors", 40 * scale, 24);

    // late responses around and past the watchdog
    set_defaults();
    cfg_wdog_cycles = 400;
    late_pct        = 25;
    late_min        = 300;
    late_max        = 900;
    err_read_pct    = 5;
    run_bags("timeouts", 30 * scale, 16);
    cfg_wdog_cycles = 32'd100000;

    // aborts in the middle of everything
    set_defaults();
    err_read_pct    = 5;
    cfg_wdog_cycles = 600;
    late_pct        = 10;
    late_min        = 500;
    late_max        = 900;
    abort_per_mille = 15;
    run_bags("aborts", 40 * scale, 16);
    cfg_wdog_cycles = 32'd100000;

    // hot rows only, heavy merging
    set_defaults();
    hot_pct = 95;
    run_bags("hot", 30 * scale, 32);

    // the pool's two passes over INT4 beats, with errors and splits
    set_defaults();
    int4_passes  = 1;
    err_read_pct = 5;
    split_pct    = 30;
    beats_max    = 8;
    run_bags("int4", 20 * scale, 16);

    // both ports capped at one beat in two cycles
    set_defaults();
    rate_cap[0]  = 1;
    rate_cap[1]  = 1;
    r_gap_pct    = 0;
    lat_min      = 20;
    lat_max      = 120;
    err_read_pct = 5;
    run_bags("capped", 30 * scale, 24);

    // The bandwidth workload's shape: 128-byte rows spread evenly over both ports, each capped
    // at one beat in two cycles and taking every AR, 192 +/- 64 cycles of latency. With both
    // ports keeping up, no read may wait for a full port queue.
    if (ROW_PORTS == 2) begin
      set_defaults();
      rate_cap[0]      = 1;
      rate_cap[1]      = 1;
      ar_ready_pct     = 100;
      r_gap_pct        = 0;
      pb_ready_pct     = 100;
      mq_pct           = 100;
      hot_pct          = 0;
      split_pct        = 0;
      beats_min        = 2;
      beats_max        = 2;
      lat_min          = 128;
      lat_max          = 256;
      fill_pct         = 0;
      queue_waits      = 0;
      r_busy           = 0;
      bandwidth_cycles = 0;
      bandwidth_window = 1;
      run_bags("bandwidth", 20 * scale, 32);
      bandwidth_window = 0;
      checks++;
      if (queue_waits != 0)
        fail($sformatf("bandwidth: reads waited %0d cycles for a full port queue", queue_waits));
      $display("bandwidth: R beats in %0d of %0d cycles, reads waiting for a port queue %0d cycles",
               r_busy, bandwidth_cycles, queue_waits);
    end

    // most rows on port 1, port 0 capped, ARs taken slowly, lost reads and aborts while the
    // port queues fill
    set_defaults();
    port1_pct       = 80;
    rate_cap[0]     = 1;
    ar_ready_pct    = 25;
    err_read_pct    = 5;
    cfg_wdog_cycles = 600;
    late_pct        = 10;
    late_min        = 500;
    late_max        = 900;
    abort_per_mille = 15;
    run_bags("port stalls", 30 * scale, 16);
    cfg_wdog_cycles = 32'd100000;
  endtask

  // MAIN
  initial begin
    string  test;
    longint init_cycles;
    int     scale;
    int     assertion_failures;
    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("scale=%d", scale)) scale = 1;
    errors          = 0;
    checks          = 0;
    cycle           = 0;
    counted         = 0;
    next_serial     = 1;
    next_request    = 0;
    next_bag        = 0;
    gen             = 0;
    send_epoch      = 0;
    tracker_epoch   = 0;
    epoch_count     = 0;
    abort_cycle     = -1;
    abort_request   = 0;
    cfg_wdog_cycles = 32'd100000;
    oldest_valid    = 0;
    oldest_slot     = 0;
    for (int i = 0; i < NUM_READS; i++) split_open[i] = null;
    set_defaults();

    rst_n = 0;
    repeat (4) @(negedge clk);
    rst_n = 1;
    init_cycles = 0;
    while (!init_done) begin
      checks++;
      if (mq_ready || rb_ready) fail("ready before the sweep ended");
      @(negedge clk);
      init_cycles++;
    end
    if (init_cycles > longint'(INIT_LIMIT)) fail($sformatf("init took %0d cycles", init_cycles));

    if (test == "all" || test == "directed") begin
      $display("%0d: fanout", cycle);
      directed_fanout();
      $display("%0d: first_beat", cycle);
      directed_first_beat();
      $display("%0d: error_merged", cycle);
      directed_error_merged();
      $display("%0d: expiry", cycle);
      directed_expiry();
      $display("%0d: expiry_race", cycle);
      directed_expiry_race();
      $display("%0d: reserve_entries", cycle);
      directed_reserve_entries();
      $display("%0d: reserve_nodes", cycle);
      directed_reserve_nodes();
      $display("%0d: abort_merge", cycle);
      directed_abort_merge();
      $display("%0d: abort_stalled", cycle);
      directed_abort_stalled();
      $display("%0d: fill_epoch", cycle);
      directed_fill_epoch();
      $display("%0d: header", cycle);
      directed_header();
      $display("%0d: abort_full", cycle);
      directed_abort_full();
      $display("%0d: both_start", cycle);
      directed_both_start();
      if (ROW_PORTS == 2) begin
        $display("%0d: abort_queues", cycle);
        directed_abort_queues();
        $display("%0d: in_order", cycle);
        directed_in_order();
      end

      // every node came back with the abort
      $display("%0d: reserve_nodes after the abort", cycle);
      directed_reserve_nodes();
    end
    if (test == "all" || test == "random") random_phases(scale);

    // END OF TEST
    $display("checks %0d, requests %0d, reads %0d, merges %0d, expiries %0d, aborts %0d", checks,
             accepted, row_reads, merges, expiries, aborts);
    $display("outcomes data %0d, row error %0d, timeout %0d, bound checks %0d, fan-out %0d",
             outcomes[OUT_DATA], outcomes[OUT_ERR], outcomes[OUT_TIMEOUT], bound_checks,
             max_fanout_seen);
    $display("coverage: first beat %0d, expiry merge %0d, abort merge %0d, expiry race %0d",
             cov_first_beat_race, cov_expiry_merge, cov_abort_merge, cov_expiry_race);
    $display("coverage: cap %0d, entry reserve %0d, node reserve %0d, split %0d, stale drop %0d",
             cov_fanout_close, cov_entry_reserve, cov_node_reserve, cov_split, cov_stale_drop);
    $display("fill: allocations %0d, records %0d, rows %0d, expiries %0d, epoch changes %0d",
             fill_allocs, fill_records, fill_rows, fill_expiries, epoch_changes);
    $display("coverage: fill beats after a clear %0d, merges of fill requests %0d, split fills %0d",
             cov_fill_cleared, cov_merge_fill, cov_fill_split);
    $display(
        "headers: checks %0d, next cycle %0d, merged %0d, split %0d, error %0d, INT4 holds %0d",
        header_checks, cov_header_next_cycle, cov_header_merged, cov_header_split,
        cov_header_error, cov_int4_hold);
    $display(
        "ports: reads %0d/%0d, expiries %0d/%0d, capped beats %0d/%0d, most ARs after an abort %0d",
        port_reads[0], port_reads[1], port_expiries[0], port_expiries[1], cov_capped_beats[0],
        cov_capped_beats[1], most_ars_after_abort);
    $display("coverage: both start %0d (lost %0d), held %0d/%0d, queue full %0d/%0d",
             cov_both_start, cov_both_start_lost, cov_port_held[0], cov_port_held[1],
             cov_queue_full[0], cov_queue_full[1]);
    $display("coverage: withdrawn %0d (both ports %0d), AR register cancelled %0d", cov_withdraw,
             cov_withdraw_both, cov_ar_cancel);
    $display("coverage: splits %0d/%0d, a full queue holding a read for the other port %0d",
             cov_split_port[0], cov_split_port[1], cov_queue_blocks_other);
    if (merges == 0) fail("no merge seen");
    if (wrong_port != 0) fail($sformatf("%0d reads on the wrong port", wrong_port));
    if (ROW_PORTS == 1 && port_reads[1] != 0) fail("reads on port 1 of a one-port build");
    if (ROW_PORTS == 2) begin
      if (port_reads[0] == 0 || port_reads[1] == 0) fail("a port carried no read");
      if (cov_port_held[0] == 0 || cov_port_held[1] == 0)
        fail("no port held by the arbiter while the other was granted");
      if (cov_split_port[0] == 0 || cov_split_port[1] == 0) fail("no split read on each port");
      if (cov_queue_blocks_other == 0) fail("no full queue holding a read for the other port");
    end
    if (header_checks == 0 || cov_header_merged == 0 || cov_header_split == 0 || cov_int4_hold == 0)
      fail("header scenarios missing");
    if (fill_rows == 0 || cov_merge_fill == 0 || epoch_changes == 0 || cov_fill_cleared == 0)
      fail("fill tap scenarios missing");
    if (test == "all" || test == "directed") begin
      if (cov_first_beat_race == 0) fail("no merge in the cycle of a first beat");
      if (cov_expiry_merge == 0) fail("no merge in the cycle of an expiry");
      if (cov_abort_merge == 0) fail("no merge in the cycle of an abort");
      if (cov_abort_stalled == 0) fail("no abort with the walker held back");
      if (cov_expiry_race == 0) fail("no last beat in the cycle of an expiry");
      if (cov_fanout_close == 0) fail("fan-out cap never reached");
      if (cov_entry_reserve == 0 || cov_node_reserve == 0) fail("credit reserve never used");
      if (outcomes[OUT_ERR] == 0 || outcomes[OUT_TIMEOUT] == 0) fail("flagged outcomes missing");
      if (fill_expiries == 0) fail("no fill entry expired");
      if (cov_header_next_cycle == 0 || cov_header_error == 0)
        fail("no second beat in the cycle after its header, or no error on a header beat");
      if (ROW_PORTS == 2 && (cov_both_start_lost == 0 || cov_withdraw_both == 0 ||
                             cov_queue_full[0] == 0 || cov_queue_full[1] == 0))
        fail("no lost reads started together, or no withdrawal with both queues full");
      if ((ROW_PORTS == 2 && cov_withdraw == 0) || cov_ar_cancel == 0)
        fail("no withdrawal or cancelled AR register");
    end
    if (test == "all" || test == "random") begin
      if (bound_checks == 0) fail("oldest-bag bound never checked");
      if (outcomes[OUT_ERR] == 0 || outcomes[OUT_TIMEOUT] == 0 || aborts == 0)
        fail("random phases missed errors, timeouts or aborts");
      if (port_expiries[0] == 0 || (ROW_PORTS == 2 && port_expiries[1] == 0))
        fail("no expiry on each port");
      if (cov_capped_beats[0] == 0 || (ROW_PORTS == 2 && cov_capped_beats[1] == 0))
        fail("no beat under the rate cap on each port");
    end

    // failures of the tracker's and read master's own checkers
    assertion_failures = u_mshr.u_mshr_sva.failures + u_mshr.u_cam.u_cam_sva.failures +
        u_mshr.u_walk.u_walk_sva.failures + u_mshr.u_free_entries.u_queue_sva.failures +
        u_mshr.u_free_nodes.u_queue_sva.failures + u_mshr.u_timeouts.u_queue_sva.failures +
        u_axi_rd.u_axi_rd_sva.failures + u_axi_rd.u_port0.u_axi_rd_port_sva.failures +
        port1_sva_failures;
    if (assertion_failures != 0) fail($sformatf("%0d assertion failures", assertion_failures));
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
