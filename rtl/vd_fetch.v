// Descriptor and index fetcher: offsets, IDs and weights to bag headers and items.
`include "vd_defines.vh"

module vd_fetch (
    input  wire                     clk,
    input  wire                     rst_n,
    /* verilator lint_off SYMRSVDWORD */
    // The name is fixed by the top level.
    input  wire                     abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                     idle,
    input  wire                     job_valid,
    output wire                     job_ready,
    input  wire                     job_bank,
    input  wire [    `VD_JOB_W-1:0] job_data,
    input  wire                     fm_wr_valid,
    input  wire                     fm_wr_bank,
    input  wire [   `VD_FEAT_W-1:0] fm_wr_index,
    input  wire [     `VD_FM_W-1:0] fm_wr_data,
    output wire [              2:0] rd_req_valid,
    input  wire [              2:0] rd_req_ready,
    output wire [ 3*`VD_ADDR_W-1:0] rd_req_addr,
    output wire [          3*8-1:0] rd_req_len,
    input  wire [              2:0] rd_resp_valid,
    input  wire [`VD_BUSDATA_W-1:0] rd_resp_data,
    input  wire                     rd_resp_err,
    /* verilator lint_off UNUSEDSIGNAL */
    // Streams count their own beats.
    input  wire                     rd_resp_last,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                     fq_valid,
    input  wire                     fq_ready,
    output wire                     fq_hdr,
    output wire                     fq_bank,
    output wire [    `VD_TBL_W-1:0] fq_table,
    output wire [   `VD_MODE_W-1:0] fq_mode,
    output wire [    `VD_FMT_W-1:0] fq_fmt,
    output wire [   `VD_FRAC_W-1:0] fq_frac,
    output wire [  `VD_BEATS_W-1:0] fq_beats,
    output wire [  `VD_ELEMS_W-1:0] fq_elems,
    output wire [  `VD_CAUSE_W-1:0] fq_cause,
    output wire [    `VD_LEN_W-1:0] fq_count,
    output wire [   `VD_ADDR_W-1:0] fq_emb_addr,
    output wire [   `VD_ADDR_W-1:0] fq_stat_addr,
    output wire                     fq_job_last,
    output wire [    `VD_KEY_W-1:0] fq_key,
    output wire [    `VD_WGT_W-1:0] fq_weight,
    output wire [  `VD_IFLAG_W-1:0] fq_flag
);

  localparam BAGS_W = `VD_BAG_W + 1;  // bags of one job
  localparam OFF_CNT_W = `VD_BAG_W + 2;  // offset words of one job, two for each packed pair
  localparam BAG_W = 1 + 1 + `VD_TBL_W + `VD_MODE_W + `VD_FMT_W + `VD_FRAC_W + `VD_BEATS_W +
      `VD_ELEMS_W + `VD_CAUSE_W + `VD_LEN_W + 4 + 26;
  localparam BAG_DEPTH = 64;
  localparam BAG_COUNT_W = $clog2(BAG_DEPTH + 1);
  localparam [BAG_COUNT_W-1:0] BAG_LIMIT = BAG_DEPTH - 3;  // room for the two compare stages

  localparam PEEK_W = 2;
  localparam [PEEK_W-1:0] PEEK_IDLE = 2'd0;
  localparam [PEEK_W-1:0] PEEK_COUNT = 2'd1;
  localparam [PEEK_W-1:0] PEEK_PUSH = 2'd2;
  localparam [PEEK_W-1:0] PEEK_HELD = 2'd3;

  // JOB CONTEXTS
  // The next job is read from job_data while it waits, so its offsets arrive early. It is taken
  // only once the previous job's last item has left.
  reg  [2*`VD_ADDR_W-1:0] ctx_offsets_addr;
  reg  [2*`VD_ADDR_W-1:0] ctx_ids_addr;
  reg  [2*`VD_ADDR_W-1:0] ctx_weights_addr;
  reg  [2*`VD_ADDR_W-1:0] ctx_emb;
  reg  [2*`VD_ADDR_W-1:0] ctx_status;
  reg  [        2*32-1:0] ctx_stride;
  reg  [        2*32-1:0] ctx_num_ids;
  reg  [             1:0] ctx_packed;
  reg  [        2*32-1:0] ctx_id_bytes;
  reg  [        2*16-1:0] ctx_last_sample;
  reg  [2*`VD_FEAT_W-1:0] ctx_last_feature;
  reg  [             1:0] ctx_bank;
  reg  [             1:0] ctx_loaded;
  reg  [             1:0] ctx_validated;
  reg  [             1:0] ctx_taken;
  reg  [      PEEK_W-1:0] peek_state_reg;
  reg                     peek_ctx_reg;
  reg  [      BAGS_W-1:0] bags_reg;
  reg  [            19:0] bags_low_reg;  // samples times features 3:0
  reg  [            18:0] bags_high_reg;  // samples times features 6:4
  reg                     job_open_reg;
  reg                     open_ctx_reg;
  reg                     aborting_reg;
  wire                    peek_load;
  wire                    peek_push;
  wire                    take;
  wire                    off_room;
  wire                    check_done;
  wire                    check_done_ctx;
  wire                    sent;
  wire [            15:0] job_samples;
  wire [             6:0] job_features;
  wire [             2:0] stream_idle;
  wire [      BAGS_W-1:0] offsets_count;

  assign job_samples = job_data[`VD_JOB_SAMPLES];
  assign job_features = job_data[`VD_JOB_FEATURES];
  assign peek_load = (peek_state_reg == PEEK_IDLE) && job_valid && !aborting_reg && !abort &&
      !ctx_loaded[peek_ctx_reg];
  assign peek_push = (peek_state_reg == PEEK_PUSH) && off_room && !abort;
  assign job_ready = (peek_state_reg == PEEK_HELD) && !job_open_reg && !abort;
  assign take = job_valid && job_ready;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      peek_state_reg <= PEEK_IDLE;
      peek_ctx_reg   <= 1'b0;
      job_open_reg   <= 1'b0;
      open_ctx_reg   <= 1'b0;
      ctx_loaded     <= 2'b00;
      ctx_validated  <= 2'b00;
      ctx_taken      <= 2'b00;
    end else begin
      case (peek_state_reg)
        PEEK_IDLE: begin
          if (peek_load) begin
            peek_state_reg <= PEEK_COUNT;
          end
        end
        PEEK_COUNT: begin
          peek_state_reg <= PEEK_PUSH;
        end
        PEEK_PUSH: begin
          if (peek_push) begin
            peek_state_reg <= PEEK_HELD;
          end
        end
        default: begin
          if (take) begin
            peek_state_reg <= PEEK_IDLE;
            peek_ctx_reg   <= !peek_ctx_reg;
          end
        end
      endcase

      if (peek_push) begin
        ctx_loaded[peek_ctx_reg] <= 1'b1;
      end
      if (check_done) begin
        ctx_validated[check_done_ctx] <= 1'b1;
      end
      if (take) begin
        ctx_taken[peek_ctx_reg] <= 1'b1;
        job_open_reg            <= 1'b1;
        open_ctx_reg            <= peek_ctx_reg;
      end else if (sent) begin
        job_open_reg <= 1'b0;
      end
      if (sent) begin
        ctx_loaded[open_ctx_reg]    <= 1'b0;
        ctx_validated[open_ctx_reg] <= 1'b0;
        ctx_taken[open_ctx_reg]     <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (peek_load) begin
      ctx_offsets_addr[peek_ctx_reg*`VD_ADDR_W+:`VD_ADDR_W] <= job_data[`VD_JOB_OFFSETS_ADDR];
      ctx_ids_addr[peek_ctx_reg*`VD_ADDR_W+:`VD_ADDR_W]     <= job_data[`VD_JOB_IDS_ADDR];
      ctx_weights_addr[peek_ctx_reg*`VD_ADDR_W+:`VD_ADDR_W] <= job_data[`VD_JOB_WEIGHTS_ADDR];
      ctx_emb[peek_ctx_reg*`VD_ADDR_W+:`VD_ADDR_W]          <= job_data[`VD_JOB_EMB_ADDR];
      ctx_status[peek_ctx_reg*`VD_ADDR_W+:`VD_ADDR_W]       <= job_data[`VD_JOB_STATUS_ADDR];
      ctx_stride[peek_ctx_reg*32+:32]                       <= job_data[`VD_JOB_STRIDE];
      ctx_num_ids[peek_ctx_reg*32+:32]                      <= job_data[`VD_JOB_NUM_IDS];
      ctx_packed[peek_ctx_reg]                              <= job_data[`VD_JOB_PACKED];
      ctx_id_bytes[peek_ctx_reg*32+:32]                     <= job_data[`VD_JOB_ID_BYTES];
      ctx_last_sample[peek_ctx_reg*16+:16]                  <= job_samples - 1'b1;
      ctx_last_feature[peek_ctx_reg*`VD_FEAT_W+:`VD_FEAT_W] <= job_features[5:0] - 1'b1;
      ctx_bank[peek_ctx_reg]                                <= job_bank;
    end
    if (peek_load) begin
      bags_low_reg  <= job_samples * job_features[3:0];
      bags_high_reg <= job_samples * job_features[6:4];
    end
    if (peek_state_reg == PEEK_COUNT) begin
      bags_reg <= {3'd0, bags_low_reg} + {bags_high_reg, 4'd0};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aborting_reg <= 1'b0;
    end else if (abort) begin
      aborting_reg <= 1'b1;
    end else if (&stream_idle) begin
      aborting_reg <= 1'b0;
    end
  end

  // OFFSETS STREAM
  // A packed job's offset pairs come as two words each, the ID offset first.
  wire                 off_valid;
  wire                 off_ready;
  wire [         31:0] off_data;
  wire                 off_err;
  wire [OFF_CNT_W-1:0] off_words;

  assign offsets_count = bags_reg + 1'b1;
  assign off_words = ctx_packed[peek_ctx_reg] ? {offsets_count, 1'b0} : {1'b0, offsets_count};

  // The offsets and weights streams take no packed ranges, so their decoder ports stay open.
  /* verilator lint_off PINCONNECTEMPTY */
  vd_fetch_stream #(
      .ELEM_W     (32),
      .ELEM_SHIFT (3),
      .BUF_BEATS  (32),
      .MAX_BURST  (8),
      .CNT_W      (OFF_CNT_W),
      .RANGE_DEPTH(2),
      .RANGE_ROOM (1),
      .QUEUE_DEPTH(2)
  ) u_offsets (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .idle         (stream_idle[0]),
      .ctx_addr     (ctx_offsets_addr),
      .range_valid  (peek_push),
      .range_room   (off_room),
      .range_ctx    (peek_ctx_reg),
      .range_packed (1'b0),
      .range_start  (32'd0),
      .range_count  (off_words),
      .range_items  ({`VD_LEN_W{1'b0}}),
      .range_release(1'b1),
      .rd_req_valid (rd_req_valid[0]),
      .rd_req_ready (rd_req_ready[0]),
      .rd_req_addr  (rd_req_addr[0*`VD_ADDR_W+:`VD_ADDR_W]),
      .rd_req_len   (rd_req_len[0*8+:8]),
      .rd_resp_valid(rd_resp_valid[0]),
      .rd_resp_data (rd_resp_data),
      .rd_resp_err  (rd_resp_err),
      .elem_valid   (off_valid),
      .elem_ready   (off_ready),
      .elem_data    (off_data),
      .elem_err     (off_err),
      .rec_valid    (),
      .rec_ready    (1'b0),
      .rec_lane     (),
      .rec_bytes    (),
      .rec_items    (),
      .rec_shared   (),
      .beat_valid   (),
      .beat_room    (3'd0),
      .beat_data    (),
      .beat_err     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // VALIDATION
  wire                   bag_room;
  wire                   bag_push;
  wire                   bag_ctx;
  wire                   bag_bank;
  wire [  `VD_TBL_W-1:0] bag_table;
  wire [ `VD_MODE_W-1:0] bag_mode;
  wire [  `VD_FMT_W-1:0] bag_fmt;
  wire [ `VD_FRAC_W-1:0] bag_frac;
  wire [`VD_BEATS_W-1:0] bag_beats;
  wire [`VD_ELEMS_W-1:0] bag_elems;
  wire [`VD_CAUSE_W-1:0] bag_cause;
  wire [  `VD_LEN_W-1:0] bag_count;
  wire                   bag_job_last;
  wire                   bag_sample_end;
  wire                   bag_weighted;
  wire                   bag_packed;
  wire [           25:0] bag_offset;
  wire                   id_room;
  wire                   id_range_valid;
  wire                   id_range_ctx;
  wire                   id_range_packed;
  wire [           31:0] id_range_start;
  wire [`VD_BYTES_W-1:0] id_range_count;
  wire [  `VD_LEN_W-1:0] id_range_items;
  wire                   id_range_release;
  wire                   wt_room;
  wire                   wt_range_valid;
  wire                   wt_range_ctx;
  wire [           31:0] wt_range_start;
  wire [  `VD_LEN_W-1:0] wt_range_count;
  wire                   wt_range_release;
  wire                   check_idle;

  vd_fetch_check u_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .abort           (abort),
      .idle            (check_idle),
      .fm_wr_valid     (fm_wr_valid),
      .fm_wr_bank      (fm_wr_bank),
      .fm_wr_index     (fm_wr_index),
      .fm_wr_data      (fm_wr_data),
      .ctx_ready       (ctx_loaded & ~ctx_validated),
      .ctx_bank        (ctx_bank),
      .ctx_num_ids     (ctx_num_ids),
      .ctx_packed      (ctx_packed),
      .ctx_id_bytes    (ctx_id_bytes),
      .ctx_last_sample (ctx_last_sample),
      .ctx_last_feature(ctx_last_feature),
      .done_valid      (check_done),
      .done_ctx        (check_done_ctx),
      .off_valid       (off_valid),
      .off_ready       (off_ready),
      .off_data        (off_data),
      .off_err         (off_err),
      .bag_room        (bag_room),
      .bag_valid       (bag_push),
      .bag_ctx         (bag_ctx),
      .bag_bank        (bag_bank),
      .bag_table       (bag_table),
      .bag_mode        (bag_mode),
      .bag_fmt         (bag_fmt),
      .bag_frac        (bag_frac),
      .bag_beats       (bag_beats),
      .bag_elems       (bag_elems),
      .bag_cause       (bag_cause),
      .bag_count       (bag_count),
      .bag_job_last    (bag_job_last),
      .bag_sample_end  (bag_sample_end),
      .bag_weighted    (bag_weighted),
      .bag_packed      (bag_packed),
      .bag_offset      (bag_offset),
      .id_room         (id_room),
      .id_valid        (id_range_valid),
      .id_ctx          (id_range_ctx),
      .id_packed       (id_range_packed),
      .id_start        (id_range_start),
      .id_count        (id_range_count),
      .id_items        (id_range_items),
      .id_release      (id_range_release),
      .wt_room         (wt_room),
      .wt_valid        (wt_range_valid),
      .wt_ctx          (wt_range_ctx),
      .wt_start        (wt_range_start),
      .wt_count        (wt_range_count),
      .wt_release      (wt_range_release)
  );

  // BAG QUEUE
  // The room flag covers every push, and the assertions check the queue's own flag.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   bag_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   bag_out_valid;
  wire                   bag_out_ready;
  wire [      BAG_W-1:0] bag_out_data;
  wire [BAG_COUNT_W-1:0] bag_fifo_count;
  wire                   next_ctx;
  wire                   next_bank;
  wire [  `VD_TBL_W-1:0] next_table;
  wire [ `VD_MODE_W-1:0] next_mode;
  wire [  `VD_FMT_W-1:0] next_fmt;
  wire [ `VD_FRAC_W-1:0] next_frac;
  wire [`VD_BEATS_W-1:0] next_beats;
  wire [`VD_ELEMS_W-1:0] next_elems;
  wire [`VD_CAUSE_W-1:0] next_cause;
  wire [  `VD_LEN_W-1:0] next_count;
  wire                   next_job_last;
  wire                   next_sample_end;
  wire                   next_weighted;
  wire                   next_packed;
  wire [           25:0] next_offset;

  vd_fifo #(
      .WIDTH(BAG_W),
      .DEPTH(BAG_DEPTH)
  ) u_bag_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(abort),
      .in_valid(bag_push),
      .in_ready(bag_in_ready),
      .in_data({
        bag_ctx,
        bag_bank,
        bag_table,
        bag_mode,
        bag_fmt,
        bag_frac,
        bag_beats,
        bag_elems,
        bag_cause,
        bag_count,
        bag_job_last,
        bag_sample_end,
        bag_weighted,
        bag_packed,
        bag_offset
      }),
      .out_valid(bag_out_valid),
      .out_ready(bag_out_ready),
      .out_data(bag_out_data),
      .count(bag_fifo_count)
  );

  assign bag_room = (bag_fifo_count <= BAG_LIMIT);
  assign {next_ctx, next_bank, next_table, next_mode, next_fmt, next_frac, next_beats, next_elems,
          next_cause, next_count, next_job_last, next_sample_end, next_weighted, next_packed,
          next_offset} = bag_out_data;

  // ID STREAM
  // Raw ranges count IDs and packed ranges count bytes. The beats of a packed range go to the
  // decoder with a record of each bag.
  localparam WINDOW_SLOTS = 4;
  localparam ROOM_W = $clog2(WINDOW_SLOTS) + 1;

  wire                     id_valid;
  wire                     id_ready;
  wire [    `VD_KEY_W-1:0] id_data;
  wire                     id_err;
  wire                     rec_valid;
  wire                     rec_ready;
  wire [              4:0] rec_lane;
  wire [  `VD_BYTES_W-1:0] rec_bytes;
  wire [    `VD_LEN_W-1:0] rec_items;
  wire                     rec_shared;
  wire                     beat_valid;
  wire [       ROOM_W-1:0] beat_room;
  wire [`VD_BUSDATA_W-1:0] beat_data;
  wire                     beat_err;

  vd_fetch_stream #(
      .ELEM_W     (`VD_KEY_W),
      .ELEM_SHIFT (2),
      .BUF_BEATS  (256),
      .MAX_BURST  (32),
      .CNT_W      (`VD_BYTES_W),
      .RANGE_DEPTH(8),
      .RANGE_ROOM (3),
      .QUEUE_DEPTH(32),
      .COPIES     (2),
      .PACKED     (1),
      .ROOM_W     (ROOM_W)
  ) u_ids (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .idle         (stream_idle[1]),
      .ctx_addr     (ctx_ids_addr),
      .range_valid  (id_range_valid),
      .range_room   (id_room),
      .range_ctx    (id_range_ctx),
      .range_packed (id_range_packed),
      .range_start  (id_range_start),
      .range_count  (id_range_count),
      .range_items  (id_range_items),
      .range_release(id_range_release),
      .rd_req_valid (rd_req_valid[1]),
      .rd_req_ready (rd_req_ready[1]),
      .rd_req_addr  (rd_req_addr[1*`VD_ADDR_W+:`VD_ADDR_W]),
      .rd_req_len   (rd_req_len[1*8+:8]),
      .rd_resp_valid(rd_resp_valid[1]),
      .rd_resp_data (rd_resp_data),
      .rd_resp_err  (rd_resp_err),
      .elem_valid   (id_valid),
      .elem_ready   (id_ready),
      .elem_data    (id_data),
      .elem_err     (id_err),
      .rec_valid    (rec_valid),
      .rec_ready    (rec_ready),
      .rec_lane     (rec_lane),
      .rec_bytes    (rec_bytes),
      .rec_items    (rec_items),
      .rec_shared   (rec_shared),
      .beat_valid   (beat_valid),
      .beat_room    (beat_room),
      .beat_data    (beat_data),
      .beat_err     (beat_err)
  );

  // DECODER
  wire                   dec_valid;
  wire                   dec_ready;
  wire [  `VD_KEY_W-1:0] dec_key;
  wire [`VD_IFLAG_W-1:0] dec_flag;
  wire                   dec_idle;

  vd_fetch_varint #(
      .SLOTS(WINDOW_SLOTS)
  ) u_varint (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (abort),
      .idle      (dec_idle),
      .rec_valid (rec_valid),
      .rec_ready (rec_ready),
      .rec_lane  (rec_lane),
      .rec_bytes (rec_bytes),
      .rec_items (rec_items),
      .rec_shared(rec_shared),
      .beat_valid(beat_valid),
      .beat_room (beat_room),
      .beat_data (beat_data),
      .beat_err  (beat_err),
      .dec_valid (dec_valid),
      .dec_ready (dec_ready),
      .dec_key   (dec_key),
      .dec_flag  (dec_flag)
  );

  // WEIGHT STREAM
  wire                 wt_valid;
  wire                 wt_ready;
  wire [`VD_WGT_W-1:0] wt_data;
  wire                 wt_err;

  /* verilator lint_off PINCONNECTEMPTY */
  vd_fetch_stream #(
      .ELEM_W     (`VD_WGT_W),
      .ELEM_SHIFT (5),
      .BUF_BEATS  (32),
      .MAX_BURST  (4),
      .CNT_W      (`VD_LEN_W),
      .RANGE_DEPTH(8),
      .RANGE_ROOM (3),
      .QUEUE_DEPTH(32)
  ) u_weights (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .idle         (stream_idle[2]),
      .ctx_addr     (ctx_weights_addr),
      .range_valid  (wt_range_valid),
      .range_room   (wt_room),
      .range_ctx    (wt_range_ctx),
      .range_packed (1'b0),
      .range_start  (wt_range_start),
      .range_count  (wt_range_count),
      .range_items  ({`VD_LEN_W{1'b0}}),
      .range_release(wt_range_release),
      .rd_req_valid (rd_req_valid[2]),
      .rd_req_ready (rd_req_ready[2]),
      .rd_req_addr  (rd_req_addr[2*`VD_ADDR_W+:`VD_ADDR_W]),
      .rd_req_len   (rd_req_len[2*8+:8]),
      .rd_resp_valid(rd_resp_valid[2]),
      .rd_resp_data (rd_resp_data),
      .rd_resp_err  (rd_resp_err),
      .elem_valid   (wt_valid),
      .elem_ready   (wt_ready),
      .elem_data    (wt_data),
      .elem_err     (wt_err),
      .rec_valid    (),
      .rec_ready    (1'b0),
      .rec_lane     (),
      .rec_bytes    (),
      .rec_items    (),
      .rec_shared   (),
      .beat_valid   (),
      .beat_room    (3'd0),
      .beat_data    (),
      .beat_err     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // EMITTER
  wire emit_idle;

  vd_fetch_emit u_emit (
      .clk           (clk),
      .rst_n         (rst_n),
      .abort         (abort),
      .idle          (emit_idle),
      .ctx_taken     (ctx_taken),
      .ctx_emb       (ctx_emb),
      .ctx_stride    (ctx_stride),
      .ctx_status    (ctx_status),
      .sent_valid    (sent),
      .bag_valid     (bag_out_valid),
      .bag_ready     (bag_out_ready),
      .bag_ctx       (next_ctx),
      .bag_bank      (next_bank),
      .bag_table     (next_table),
      .bag_mode      (next_mode),
      .bag_fmt       (next_fmt),
      .bag_frac      (next_frac),
      .bag_beats     (next_beats),
      .bag_elems     (next_elems),
      .bag_cause     (next_cause),
      .bag_count     (next_count),
      .bag_job_last  (next_job_last),
      .bag_sample_end(next_sample_end),
      .bag_weighted  (next_weighted),
      .bag_packed    (next_packed),
      .bag_offset    (next_offset),
      .id_valid      (id_valid),
      .id_ready      (id_ready),
      .id_data       (id_data),
      .id_err        (id_err),
      .dec_valid     (dec_valid),
      .dec_ready     (dec_ready),
      .dec_key       (dec_key),
      .dec_flag      (dec_flag),
      .wt_valid      (wt_valid),
      .wt_ready      (wt_ready),
      .wt_data       (wt_data),
      .wt_err        (wt_err),
      .fq_valid      (fq_valid),
      .fq_ready      (fq_ready),
      .fq_hdr        (fq_hdr),
      .fq_bank       (fq_bank),
      .fq_table      (fq_table),
      .fq_mode       (fq_mode),
      .fq_fmt        (fq_fmt),
      .fq_frac       (fq_frac),
      .fq_beats      (fq_beats),
      .fq_elems      (fq_elems),
      .fq_cause      (fq_cause),
      .fq_count      (fq_count),
      .fq_emb_addr   (fq_emb_addr),
      .fq_stat_addr  (fq_stat_addr),
      .fq_job_last   (fq_job_last),
      .fq_key        (fq_key),
      .fq_weight     (fq_weight),
      .fq_flag       (fq_flag)
  );

  assign idle = (peek_state_reg == PEEK_IDLE) && (ctx_loaded == 2'b00) && !job_open_reg &&
      !aborting_reg && check_idle && emit_idle && dec_idle && !bag_out_valid && (&stream_idle);

endmodule
