// Hot-row cache between the hash unit and the miss tracker.
`include "vd_defines.vh"

module vd_cache #(
    parameter CACHE_KB = 256  // 64 or 256
) (
    input  wire clk,
    input  wire rst_n,
    /* verilator lint_off SYMRSVDWORD */
    // port name shared by every unit of the top level
    input  wire abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire idle,

    // copies of rst_n for each way's tag and data banks
    input wire [`VD_WAYS-1:0] way_rst_n,

    // table copy writes
    input wire                  tbl_wr_valid,
    input wire                  tbl_wr_bank,
    input wire [ `VD_TBL_W-1:0] tbl_wr_index,
    input wire [  `VD_TD_W-1:0] tbl_wr_data,
    input wire [`VD_ROW1_W-1:0] tbl_wr_row1,

    // job start
    input wire cj_valid,
    input wire cj_bank,
    input wire cj_keep,

    // row reads from the hash unit
    input  wire                   rq_valid,
    output wire                   rq_ready,
    input  wire [ `VD_SLOT_W-1:0] rq_slot,
    input  wire [  `VD_GEN_W-1:0] rq_gen,
    input  wire                   rq_bank,
    input  wire [  `VD_TBL_W-1:0] rq_table,
    input  wire [  `VD_ROW_W-1:0] rq_row,
    input  wire [ `VD_ADDR_W-1:0] rq_addr,
    input  wire                   rq_port,
    input  wire [`VD_BEATS_W-1:0] rq_beats,
    input  wire [  `VD_WGT_W-1:0] rq_weight,
    input  wire [ `VD_MODE_W-1:0] rq_mode,
    input  wire [  `VD_FMT_W-1:0] rq_fmt,
    input  wire [ `VD_FRAC_W-1:0] rq_frac,
    input  wire [  `VD_SET_W-1:0] rq_set,

    // misses and bypassed reads to the miss tracker
    output wire                   mq_valid,
    input  wire                   mq_ready,
    output wire [ `VD_SLOT_W-1:0] mq_slot,
    output wire [  `VD_GEN_W-1:0] mq_gen,
    output wire                   mq_bank,
    output wire [  `VD_TBL_W-1:0] mq_table,
    output wire [  `VD_ROW_W-1:0] mq_row,
    output wire [ `VD_ADDR_W-1:0] mq_addr,
    output wire                   mq_port,
    output wire [`VD_BEATS_W-1:0] mq_beats,
    output wire [  `VD_WGT_W-1:0] mq_weight,
    output wire [ `VD_MODE_W-1:0] mq_mode,
    output wire [  `VD_FMT_W-1:0] mq_fmt,
    output wire [ `VD_FRAC_W-1:0] mq_frac,
    output wire [  `VD_SET_W-1:0] mq_set,
    output wire                   mq_fill,
    output wire [ `VD_FCTX_W-1:0] mq_fctx,
    output wire                   mq_epoch,

    // fill beats and expiries from the miss tracker
    input wire                     fb_valid,
    input wire [  `VD_ENTRY_W-1:0] fb_entry,
    input wire [   `VD_BEAT_W-1:0] fb_beat,
    input wire [`VD_ROWDATA_W-1:0] fb_data,
    input wire                     fb_err,
    input wire                     fb_last,
    input wire [   `VD_FCTX_W-1:0] fb_fctx,
    input wire                     fx_valid,
    input wire [  `VD_ENTRY_W-1:0] fx_entry,

    // hit beats to the pool
    output wire                     hb_valid,
    input  wire                     hb_ready,
    output wire [   `VD_SLOT_W-1:0] hb_slot,
    output wire [    `VD_GEN_W-1:0] hb_gen,
    output wire [   `VD_BEAT_W-1:0] hb_beat,
    output wire [`VD_ROWDATA_W-1:0] hb_data,
    output wire [    `VD_WGT_W-1:0] hb_weight,
    output wire [   `VD_MODE_W-1:0] hb_mode,
    output wire [    `VD_FMT_W-1:0] hb_fmt,
    output wire [   `VD_FRAC_W-1:0] hb_frac,
    output wire [   `VD_QHDR_W-1:0] hb_qhdr,
    output wire [  `VD_CAUSE_W-1:0] hb_cause,
    output wire                     hb_last,

    output wire evt_cache_hit,
    output wire evt_cache_miss,
    output wire evt_cache_fill,
    output wire evt_cache_evict,
    output wire evt_cache_flush
);

  // SIZES
  localparam WAYS = `VD_WAYS;
  localparam WAY_WORDS = CACHE_KB * 4;  // 64-byte words per way, also the most sets
  localparam WORD_W = $clog2(WAY_WORDS);
  localparam HIT_DEPTH = 8;
  localparam HIT_COUNT_W = 4;
  localparam MISS_DEPTH = 4;
  localparam MISS_COUNT_W = 3;
  localparam REQ_W = 1 + `VD_FMT_W + `VD_FRAC_W + `VD_SLOT_W + `VD_GEN_W + 1 + `VD_TBL_W +
      `VD_ROW_W + `VD_ADDR_W + `VD_BEATS_W + `VD_WGT_W + `VD_MODE_W + `VD_SET_W;
  localparam REQ_TABLE_LSB = `VD_SET_W + `VD_MODE_W + `VD_WGT_W + `VD_BEATS_W + `VD_ADDR_W +
      `VD_ROW_W;
  localparam REQ_BANK = REQ_TABLE_LSB + `VD_TBL_W;
  localparam MISS_W = REQ_W + 1 + `VD_FCTX_W + 1;
  localparam CTX_PAD_W = `VD_FCTX_W - `VD_SET_W - `VD_CTAG_W - WAYS - 1;

  integer k;

  // EPOCH AND INVALIDATION
  wire keep_flush;
  wire keep_busy;
  wire [`VD_BEATS_W-1:0] line_beats;
  reg epoch_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg <= 1'b0;
    end else if (keep_flush) begin
      epoch_reg <= !epoch_reg;
    end
  end

  // STAGE 0 INPUT
  reg                     s0_valid_reg;
  reg  [       REQ_W-1:0] s0_req_reg;
  wire                    s0_bank = s0_req_reg[REQ_BANK];
  wire [      WORD_W-1:0] s0_set = s0_req_reg[WORD_W-1:0];
  wire [        WAYS-1:0] rq_mask;
  reg  [        WAYS-1:0] s0_mask;
  wire                    s0_pending;
  wire                    s0_lookup = (s0_mask != {WAYS{1'b0}});
  wire                    s0_advance;
  wire [ HIT_COUNT_W-1:0] hit_count;
  wire [MISS_COUNT_W-1:0] miss_count;
  wire                    commit_pending;
  wire                    tag_write;
  reg                     s1_valid_reg;
  reg                     s2_valid_reg;

  assign rq_ready = !s0_valid_reg || s0_advance;

  wire              rq_take = rq_valid && rq_ready;
  wire              s0_valid_next = rq_ready ? rq_valid : s0_valid_reg;
  wire [  WAYS-1:0] s0_mask_next = rq_take ? rq_mask : s0_mask;
  wire [WORD_W-1:0] s0_set_next = rq_take ? rq_set[WORD_W-1:0] : s0_set;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      s0_valid_reg <= 1'b0;
    end else begin
      s0_valid_reg <= s0_valid_next;
    end
  end

  always @(posedge clk) begin
    if (rq_take) begin
      s0_req_reg <= {
        rq_port,
        rq_fmt,
        rq_frac,
        rq_slot,
        rq_gen,
        rq_bank,
        rq_table,
        rq_row,
        rq_addr,
        rq_beats,
        rq_weight,
        rq_mode,
        rq_set
      };
      s0_mask <= rq_mask;
    end
  end

  // A lookup enters only when the hit queue and the miss FIFO have room for it and for every
  // lookup ahead of it, so nothing waits after the tag read. An allocation's tag write takes
  // the tag port.
  // Room is kept in a register, computed a cycle ahead from the counts, the stages and this
  // cycle's advance. Hits leaving the queue are not credited, which only costs room when the
  // hit queue is nearly full.
  reg room_reg;
  wire mq_pop = mq_valid && mq_ready;
  wire [HIT_COUNT_W:0] hit_next = {1'b0, hit_count} + {{HIT_COUNT_W{1'b0}}, s1_valid_reg} +
      {{HIT_COUNT_W{1'b0}}, s2_valid_reg} + {{HIT_COUNT_W{1'b0}}, s0_advance};
  wire [MISS_COUNT_W:0] miss_next = {1'b0, miss_count} + {{MISS_COUNT_W{1'b0}}, s1_valid_reg} +
      {{MISS_COUNT_W{1'b0}}, s2_valid_reg} + {{MISS_COUNT_W{1'b0}}, s0_advance} -
      {{MISS_COUNT_W{1'b0}}, mq_pop};

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      room_reg <= 1'b1;
    end else begin
      room_reg <= (hit_next < HIT_DEPTH) && (miss_next < MISS_DEPTH);
    end
  end

  assign s0_advance = s0_valid_reg && !(s0_lookup && s0_pending) && room_reg && !tag_write &&
      !keep_flush;

  // TABLE COPIES AND KEEP DECISION
  vd_cache_keep u_keep (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort       (abort),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr_bank (tbl_wr_bank),
      .tbl_wr_index(tbl_wr_index),
      .tbl_wr_data (tbl_wr_data),
      .tbl_wr_row1 (tbl_wr_row1),
      .cj_valid    (cj_valid),
      .cj_bank     (cj_bank),
      .cj_keep     (cj_keep),
      .mask_bank   (rq_bank),
      .mask_table  (rq_table),
      .mask        (rq_mask),
      .look_bank   (s0_bank),
      .look_pending(s0_pending),
      .decide_req  (s0_valid_reg && s0_lookup && s0_pending),
      .flush       (keep_flush),
      .line_beats  (line_beats),
      .busy        (keep_busy)
  );

  // TAG BANKS
  // A line's tag is written when its victim is chosen and its valid bit set at its commit.
  wire [WORD_W-1:0] commit_set;
  wire commit_fire;
  wire [`VD_ENTRY_W-1:0] commit_line;
  wire commit_held;
  wire [`VD_ENTRY_W-1:0] write_line;
  wire [1:0] commit_way;
  wire [`VD_CTAG_W-1:0] tag_write_tag;
  wire [`VD_CTAG_W-1:0] tag_rdata[0:WAYS-1];
  /* verilator lint_off UNUSEDSIGNAL */
  // the read that a lookup uses, for the checker
  wire tag_read = s0_advance && s0_lookup;
  /* verilator lint_on UNUSEDSIGNAL */
  wire evict_valid;
  wire [WORD_W-1:0] evict_set;
  wire [1:0] evict_way;

  // TAG REQUEST COPIES
  // Every way has its own request registers, loaded a cycle ahead. A lookup waiting in stage 0
  // reads its set in every cycle, and only the read of the cycle it advances in is used. The
  // write of an allocation follows its victim choice by a cycle, as the lookup expects.
  reg [WAYS-1:0] tag_en_reg;
  reg [WAYS-1:0] tag_we_reg;
  reg [WORD_W-1:0] tag_addr_reg[0:WAYS-1];
  wire tag_look_next = s0_valid_next && (s0_mask_next != {WAYS{1'b0}});

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_tag
      wire write_next = evict_valid && (evict_way == way);

      (* keep *)
      always @(posedge clk) begin
        if (!way_rst_n[way] || abort) begin
          tag_en_reg[way] <= 1'b0;
          tag_we_reg[way] <= 1'b0;
        end else begin
          tag_en_reg[way] <= tag_look_next || write_next;
          tag_we_reg[way] <= write_next;
        end
      end

      (* keep *)
      always @(posedge clk) begin
        tag_addr_reg[way] <= write_next ? evict_set : s0_set_next;
      end

      vd_ram_sp #(
          .WIDTH(`VD_CTAG_W),
          .DEPTH(WAY_WORDS)
      ) u_tag (
          .clk  (clk),
          .en   (tag_en_reg[way]),
          .we   (tag_we_reg[way]),
          .addr (tag_addr_reg[way]),
          .wdata(tag_write_tag),
          .rdata(tag_rdata[way])
      );
    end
  endgenerate

  // VALID BITS
  wire evict_held;
  reg [WAY_WORDS-1:0] line_valid_reg[0:WAYS-1];

  // VICTIM HISTORY
  // A victim's valid bit clears in the cycle after its choice, which keeps the 4,096-bit clear
  // decode off the victim choice path. A lookup therefore misses on a victim chosen up to two
  // cycles before its compare, and on a first fill beat of its set in the compare cycle.
  reg prev_evict_reg;
  reg [WORD_W-1:0] prev_evict_set_reg;
  reg [1:0] prev_evict_way_reg;
  reg prev2_evict_reg;
  reg [WORD_W-1:0] prev2_evict_set_reg;
  reg [1:0] prev2_evict_way_reg;
  wire fill_first_valid;
  wire [WORD_W-1:0] fill_first_set;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      prev_evict_reg  <= 1'b0;
      prev2_evict_reg <= 1'b0;
    end else begin
      prev_evict_reg  <= evict_valid;
      prev2_evict_reg <= prev_evict_reg;
    end
  end

  always @(posedge clk) begin
    prev_evict_set_reg  <= evict_set;
    prev_evict_way_reg  <= evict_way;
    prev2_evict_set_reg <= prev_evict_set_reg;
    prev2_evict_way_reg <= prev_evict_way_reg;
  end


  always @(posedge clk) begin
    if (!rst_n || abort || keep_flush) begin
      for (k = 0; k < WAYS; k = k + 1) begin
        line_valid_reg[k] <= {WAY_WORDS{1'b0}};
      end
    end else begin
      if (prev_evict_reg) begin
        line_valid_reg[prev_evict_way_reg][prev_evict_set_reg] <= 1'b0;
      end
      if (commit_fire) begin
        line_valid_reg[commit_way][commit_set] <= 1'b1;
      end
    end
  end

  // STAGE 1 VALID SELECT
  reg [REQ_W-1:0] s1_req_reg;
  reg [WAYS-1:0] s1_mask_reg;
  reg s1_epoch_reg;
  wire [WORD_W-1:0] s1_set = s1_req_reg[WORD_W-1:0];

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s0_advance;
    end
  end

  always @(posedge clk) begin
    if (s0_advance) begin
      s1_req_reg   <= s0_req_reg;
      s1_mask_reg  <= s0_mask;
      s1_epoch_reg <= epoch_reg;
    end
  end

  // STAGE 2 COMPARE
  reg [REQ_W-1:0] s2_req_reg;
  reg [WAYS-1:0] s2_mask_reg;
  reg s2_epoch_reg;
  reg [WAYS-1:0] s2_held_reg;
  reg [`VD_CTAG_W-1:0] s2_tag_reg[0:WAYS-1];
  reg [WORD_W-1:0] s2_base_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_req_reg   <= s1_req_reg;
      s2_mask_reg  <= s1_mask_reg;
      s2_epoch_reg <= s1_epoch_reg;
      s2_base_reg  <= s1_set * line_beats;
      for (k = 0; k < WAYS; k = k + 1) begin
        s2_held_reg[k] <= line_valid_reg[k][s1_set];
        s2_tag_reg[k]  <= tag_rdata[k];
      end
    end
  end

  wire [ `VD_SLOT_W-1:0] s2_slot;
  wire [  `VD_GEN_W-1:0] s2_gen;
  /* verilator lint_off UNUSEDSIGNAL */
  // bank, address and port only travel on to the miss tracker
  wire                   s2_port;
  wire                   s2_bank;
  wire [ `VD_ADDR_W-1:0] s2_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  `VD_TBL_W-1:0] s2_table;
  wire [  `VD_ROW_W-1:0] s2_row;
  wire [`VD_BEATS_W-1:0] s2_beats;
  wire [  `VD_WGT_W-1:0] s2_weight;
  wire [ `VD_MODE_W-1:0] s2_mode;
  wire [  `VD_FMT_W-1:0] s2_fmt;
  wire [ `VD_FRAC_W-1:0] s2_frac;
  wire [  `VD_SET_W-1:0] s2_set;

  assign {s2_port, s2_fmt, s2_frac, s2_slot, s2_gen, s2_bank, s2_table, s2_row, s2_addr, s2_beats,
          s2_weight, s2_mode, s2_set} = s2_req_reg;

  wire s2_lookup = (s2_mask_reg != {WAYS{1'b0}});
  wire [`VD_CTAG_W-1:0] s2_key = {s2_table, s2_row};
  wire s2_race = (s2_epoch_reg != epoch_reg) ||
      (fill_first_valid && (fill_first_set == s2_set[WORD_W-1:0]));
  reg [WAYS-1:0] s2_match;
  reg [1:0] s2_way;

  always @(*) begin
    s2_way = 2'd0;
    for (k = 0; k < WAYS; k = k + 1) begin
      s2_match[k] = s2_mask_reg[k] && s2_held_reg[k] && (s2_tag_reg[k] == s2_key) &&
          !(prev_evict_reg && (prev_evict_set_reg == s2_set[WORD_W-1:0]) &&
            (prev_evict_way_reg == k[1:0])) &&
          !(prev2_evict_reg && (prev2_evict_set_reg == s2_set[WORD_W-1:0]) &&
            (prev2_evict_way_reg == k[1:0]));
    end
    for (k = WAYS - 1; k >= 0; k = k - 1) begin
      if (s2_match[k]) begin
        s2_way = k[1:0];
      end
    end
  end

  wire s2_hit = s2_valid_reg && s2_lookup && !s2_race && (s2_match != {WAYS{1'b0}});
  wire s2_miss = s2_valid_reg && !s2_hit;

  // HIT QUEUE AND DATA BANKS
  wire hitq_idle;
  wire [WORD_W-1:0] probe_set;
  wire [WAYS-1:0] pinned;
  wire write_valid;
  wire [1:0] write_way;
  wire [WORD_W-1:0] write_word;
  wire [`VD_ROWDATA_W-1:0] write_data;

  vd_cache_hitq #(
      .WAY_WORDS(WAY_WORDS),
      .WORD_W   (WORD_W),
      .DEPTH    (HIT_DEPTH),
      .COUNT_W  (HIT_COUNT_W),
      .LINE_W   (`VD_ENTRY_W)
  ) u_hitq (
      .clk        (clk),
      .rst_n      (rst_n),
      .way_rst_n  (way_rst_n),
      .abort      (abort),
      .idle       (hitq_idle),
      .epoch      (epoch_reg),
      .push_valid (s2_hit),
      .push_slot  (s2_slot),
      .push_gen   (s2_gen),
      .push_weight(s2_weight),
      .push_mode  (s2_mode),
      .push_fmt   (s2_fmt),
      .push_frac  (s2_frac),
      .push_beats (s2_beats),
      .push_set   (s2_set[WORD_W-1:0]),
      .push_way   (s2_way),
      .push_base  (s2_base_reg),
      .push_epoch (s2_epoch_reg),
      .count      (hit_count),
      .pin_set    (probe_set),
      .pin_ways   (pinned),
      .fill_valid (write_valid),
      .fill_way   (write_way),
      .fill_word  (write_word),
      .fill_line  (write_line),
      .commit_wait(commit_pending),
      .commit_way (commit_way),
      .commit_line(commit_line),
      .commit_held(commit_held),
      .fill_data  (write_data),
      .hb_valid   (hb_valid),
      .hb_ready   (hb_ready),
      .hb_slot    (hb_slot),
      .hb_gen     (hb_gen),
      .hb_beat    (hb_beat),
      .hb_data    (hb_data),
      .hb_weight  (hb_weight),
      .hb_mode    (hb_mode),
      .hb_fmt     (hb_fmt),
      .hb_frac    (hb_frac),
      .hb_qhdr    (hb_qhdr),
      .hb_cause   (hb_cause),
      .hb_last    (hb_last)
  );

  // FILL
  wire fill_idle;
  reg [WAYS-1:0] probe_valid;

  always @(*) begin
    for (k = 0; k < WAYS; k = k + 1) begin
      probe_valid[k] = line_valid_reg[k][probe_set];
    end
  end

  vd_cache_fill #(
      .WORD_W(WORD_W)
  ) u_fill (
      .clk           (clk),
      .rst_n         (rst_n),
      .abort         (abort),
      .idle          (fill_idle),
      .flush         (keep_flush),
      .epoch         (epoch_reg),
      .line_beats    (line_beats),
      .fb_valid      (fb_valid),
      .fb_entry      (fb_entry),
      .fb_beat       (fb_beat),
      .fb_data       (fb_data),
      .fb_err        (fb_err),
      .fb_last       (fb_last),
      .fb_fctx       (fb_fctx),
      .fx_valid      (fx_valid),
      .fx_entry      (fx_entry),
      .probe_set     (probe_set),
      .probe_valid   (probe_valid),
      .pinned        (pinned),
      .hit_push_valid(s2_hit),
      .hit_push_set  (s2_set[WORD_W-1:0]),
      .hit_push_way  (s2_way),
      .first_valid   (fill_first_valid),
      .first_set     (fill_first_set),
      .evict_valid   (evict_valid),
      .evict_set     (evict_set),
      .evict_way     (evict_way),
      .evict_held    (evict_held),
      .tag_write     (tag_write),
      .tag_write_tag (tag_write_tag),
      .commit_pending(commit_pending),
      .commit_fire   (commit_fire),
      .commit_line   (commit_line),
      .commit_held   (commit_held),
      .commit_set    (commit_set),
      .commit_way    (commit_way),
      .write_valid   (write_valid),
      .write_way     (write_way),
      .write_word    (write_word),
      .write_data    (write_data),
      .write_line    (write_line)
  );

  // MISS OUTPUT
  wire [`VD_FCTX_W-1:0] s2_fctx = {{CTX_PAD_W{1'b0}}, s2_epoch_reg, s2_mask_reg, s2_key, s2_set};
  wire [MISS_W-1:0] miss_out;
  wire [MISS_COUNT_W-1:0] miss_fifo_count;

  /* verilator lint_off PINCONNECTEMPTY */
  vd_fifo #(
      .WIDTH(MISS_W),
      .DEPTH(MISS_DEPTH)
  ) u_miss (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abort),
      .in_valid (s2_miss),
      .in_ready (),
      .in_data  ({s2_req_reg, s2_lookup, s2_fctx, s2_epoch_reg}),
      .out_valid(mq_valid),
      .out_ready(mq_ready),
      .out_data (miss_out),
      .count    (miss_fifo_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign miss_count = miss_fifo_count;
  assign {mq_port, mq_fmt, mq_frac, mq_slot, mq_gen, mq_bank, mq_table, mq_row, mq_addr, mq_beats,
          mq_weight, mq_mode, mq_set, mq_fill, mq_fctx, mq_epoch} = miss_out;

  // EVENTS
  reg evt_hit_reg;
  reg evt_miss_reg;
  reg evt_fill_reg;
  reg evt_evict_reg;
  reg evt_flush_reg;

  // Hits count as their last beat leaves and misses as the miss tracker takes them, so a
  // lookup dropped by an abort is never counted.
  always @(posedge clk) begin
    if (!rst_n) begin
      evt_hit_reg   <= 1'b0;
      evt_miss_reg  <= 1'b0;
      evt_fill_reg  <= 1'b0;
      evt_evict_reg <= 1'b0;
      evt_flush_reg <= 1'b0;
    end else begin
      evt_hit_reg   <= hb_valid && hb_ready && hb_last && !abort;
      evt_miss_reg  <= mq_pop && mq_fill && !abort;
      evt_fill_reg  <= commit_fire && !abort;
      evt_evict_reg <= evict_valid && evict_held && !abort;
      evt_flush_reg <= keep_flush || abort;
    end
  end

  assign evt_cache_hit = evt_hit_reg;
  assign evt_cache_miss = evt_miss_reg;
  assign evt_cache_fill = evt_fill_reg;
  assign evt_cache_evict = evt_evict_reg;
  assign evt_cache_flush = evt_flush_reg;

  assign idle = !s0_valid_reg && !s1_valid_reg && !s2_valid_reg && (miss_count == 0) &&
      hitq_idle && fill_idle && !keep_busy;

endmodule
