// One 256-bit input stream: range reader, beat buffer and element unpacker.
`include "vd_defines.vh"

module vd_fetch_stream #(
    parameter ELEM_W      = 64,   // element width, ELEM_W << ELEM_SHIFT is one beat
    parameter ELEM_SHIFT  = 2,    // log2 of the elements per beat
    parameter BUF_BEATS   = 256,  // beat buffer, a power of two
    parameter MAX_BURST   = 32,   // beats per burst
    parameter CNT_W       = 11,   // elements per range
    parameter RANGE_DEPTH = 8,
    parameter RANGE_ROOM  = 3,    // free range entries behind range_room
    parameter QUEUE_DEPTH = 32,   // ranges between reader and unpacker
    parameter COPIES      = 1,    // request copies of the beat buffer
    parameter PACKED      = 0,    // byte ranges of packed bags, beats to the decoder
    parameter ROOM_W      = 3     // decoder room in beats
) (
    input  wire                     clk,
    input  wire                     rst_n,
    /* verilator lint_off SYMRSVDWORD */
    // The name is fixed by the top level.
    input  wire                     abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                     idle,
    input  wire [ 2*`VD_ADDR_W-1:0] ctx_addr,       // array base of each job context
    input  wire                     range_valid,    // push
    output wire                     range_room,
    input  wire                     range_ctx,
    input  wire                     range_packed,   // byte range of a packed bag
    input  wire [             31:0] range_start,
    input  wire [        CNT_W-1:0] range_count,    // zero for a bare release
    input  wire [    `VD_LEN_W-1:0] range_items,    // items of a packed bag
    input  wire                     range_release,  // last range of its job
    output wire                     rd_req_valid,
    input  wire                     rd_req_ready,
    output wire [   `VD_ADDR_W-1:0] rd_req_addr,
    output wire [              7:0] rd_req_len,
    input  wire                     rd_resp_valid,
    input  wire [`VD_BUSDATA_W-1:0] rd_resp_data,
    input  wire                     rd_resp_err,
    output wire                     elem_valid,
    input  wire                     elem_ready,
    output wire [       ELEM_W-1:0] elem_data,
    output wire                     elem_err,
    output wire                     rec_valid,      // push
    input  wire                     rec_ready,
    output wire [              4:0] rec_lane,
    output wire [        CNT_W-1:0] rec_bytes,
    output wire [    `VD_LEN_W-1:0] rec_items,
    output wire                     rec_shared,
    output wire                     beat_valid,     // push
    input  wire [       ROOM_W-1:0] beat_room,
    output wire [`VD_BUSDATA_W-1:0] beat_data,
    output wire                     beat_err
);

  localparam LANES = 1 << ELEM_SHIFT;
  localparam SLOT_W = $clog2(BUF_BEATS);
  localparam FREE_W = 9;  // up to 256 beats
  localparam REL_W = 33 - ELEM_SHIFT;  // beat index inside the array
  localparam LEN_W = 8;
  localparam IDX_W = 33;
  localparam LANE_W = PACKED ? 5 : ELEM_SHIFT;  // first lane, in bytes for a packed range
  localparam ITEM_W = PACKED ? `VD_LEN_W : 1;
  localparam SPAN_W = PACKED ? CNT_W - 4 : 1;  // beats of a packed range less one
  localparam RANGE_W = 1 + 1 + IDX_W + CNT_W + ITEM_W + 1;
  localparam QUEUE_W = 1 + 1 + LANE_W + CNT_W + ITEM_W + SPAN_W + 1;
  localparam BEAT_W = `VD_BUSDATA_W + 1;
  localparam ELEM_DEPTH = 4;
  localparam ELEM_COUNT_W = $clog2(ELEM_DEPTH + 1);
  localparam BOUNDARY_BEATS = 128;  // 4 KB of 32-byte beats
  localparam [LEN_W-1:0] MAX_LEN = MAX_BURST[LEN_W-1:0];
  localparam [FREE_W-1:0] ALL_FREE = BUF_BEATS[FREE_W-1:0];
  localparam RANGE_COUNT_W = $clog2(RANGE_DEPTH + 1);
  localparam integer ROOM_LIMIT_INT = RANGE_DEPTH - RANGE_ROOM;
  localparam [RANGE_COUNT_W-1:0] ROOM_LIMIT = ROOM_LIMIT_INT[RANGE_COUNT_W-1:0];

  // ABORT DRAIN
  // Reads already on the port land in reserved space and are dropped, then the state clears.
  reg               abort_reg;
  reg  [FREE_W-1:0] outstanding_reg;
  reg               req_valid_reg;
  wire              halt;
  wire              clear_now;
  wire              ctrl_rst;

  assign halt      = abort || abort_reg;
  assign clear_now = abort_reg && !req_valid_reg && (outstanding_reg == {FREE_W{1'b0}});
  assign ctrl_rst  = !rst_n || clear_now;

  always @(posedge clk) begin
    if (ctrl_rst) begin
      abort_reg <= 1'b0;
    end else if (abort) begin
      abort_reg <= 1'b1;
    end
  end

  // RANGE INPUT
  // The push is covered by range_room, and the assertions check the flag.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     range_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                     range_out_valid;
  wire                     range_pop;
  wire [      RANGE_W-1:0] range_out_data;
  wire [RANGE_COUNT_W-1:0] range_fifo_count;
  wire                     in_ctx;
  wire                     in_packed;
  wire [        IDX_W-1:0] in_first;
  wire [        CNT_W-1:0] in_count;
  wire [       ITEM_W-1:0] in_items;
  wire                     in_release;
  wire [       LANE_W-1:0] range_lane_base;
  wire                     range_packed_in;
  wire [       ITEM_W-1:0] range_items_in;
  wire [        IDX_W-1:0] range_first;

  // The lane offset of the array base is added before the queue, which takes it off the
  // queue's read path. The context's base is loaded before any range of it is pushed.
  generate
    if (PACKED) begin : g_lane_packed
      assign range_lane_base = range_packed ? ctx_addr[range_ctx*`VD_ADDR_W+:5] :
          {{(5 - ELEM_SHIFT) {1'b0}}, ctx_addr[range_ctx*`VD_ADDR_W+5-ELEM_SHIFT+:ELEM_SHIFT]};
      assign range_packed_in = range_packed;
      assign range_items_in = range_items;
    end else begin : g_lane_raw
      assign range_lane_base = ctx_addr[range_ctx*`VD_ADDR_W+5-ELEM_SHIFT+:ELEM_SHIFT];
      assign range_packed_in = 1'b0;
      assign range_items_in  = 1'b0;
      // Only a packed stream takes byte ranges.
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_range = ^{range_packed, range_items};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  assign range_first = {1'b0, range_start} + {{(IDX_W - LANE_W) {1'b0}}, range_lane_base};

  vd_fifo #(
      .WIDTH(RANGE_W),
      .DEPTH(RANGE_DEPTH)
  ) u_range_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear_now),
      .in_valid(range_valid && !halt),
      .in_ready(range_in_ready),
      .in_data({
        range_ctx, range_packed_in, range_first, range_count, range_items_in, range_release
      }),
      .out_valid(range_out_valid),
      .out_ready(range_pop),
      .out_data(range_out_data),
      .count(range_fifo_count)
  );

  assign range_room = !abort_reg && (range_fifo_count <= ROOM_LIMIT);
  assign {in_ctx, in_packed, in_first, in_count, in_items, in_release} = range_out_data;

  // BEAT BOUNDS
  reg               prep_valid_reg;
  reg               prep_ctx_reg;
  reg               prep_packed_reg;
  reg  [ IDX_W-1:0] prep_first_reg;
  reg  [ CNT_W-1:0] prep_count_reg;
  reg  [ CNT_W-1:0] prep_span_reg;
  reg  [ITEM_W-1:0] prep_items_reg;
  reg               prep_release_reg;
  reg               bound_valid_reg;
  reg               bound_ctx_reg;
  reg               bound_packed_reg;
  reg  [ REL_W-1:0] bound_first_reg;
  reg  [ REL_W-1:0] bound_last_reg;
  reg  [LANE_W-1:0] bound_lane_reg;
  reg  [ CNT_W-1:0] bound_count_reg;
  reg  [ITEM_W-1:0] bound_items_reg;
  reg  [SPAN_W-1:0] bound_span_reg;
  reg               bound_release_reg;
  wire              absorb;
  wire              bound_ready;
  wire              prep_ready;
  wire [ REL_W-1:0] prep_first_beat;
  wire [ REL_W-1:0] prep_last_beat;
  wire [LANE_W-1:0] prep_lane;
  wire [SPAN_W-1:0] prep_span_beats;
  // The lane bits of the last element do not matter.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ IDX_W-1:0] prep_last;
  /* verilator lint_on UNUSEDSIGNAL */

  assign bound_ready = !bound_valid_reg || absorb;
  assign prep_ready  = !prep_valid_reg || bound_ready;
  assign range_pop   = range_out_valid && prep_ready && !halt;
  assign prep_last   = prep_first_reg + {{(IDX_W - CNT_W) {1'b0}}, prep_span_reg};

  // A packed range counts bytes, so its beat is the index over 32.
  generate
    if (PACKED) begin : g_bound_packed
      // The lane of the range's last byte does not matter.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CNT_W:0] span_bytes = {{(CNT_W - 4) {1'b0}}, prep_first_reg[4:0]} + {1'b0, prep_span_reg};
      /* verilator lint_on UNUSEDSIGNAL */

      assign prep_first_beat = prep_packed_reg ?
          {{(5 - ELEM_SHIFT) {1'b0}}, prep_first_reg[IDX_W-1:5]} : prep_first_reg[IDX_W-1:ELEM_SHIFT];
      assign prep_last_beat = prep_packed_reg ?
          {{(5 - ELEM_SHIFT) {1'b0}}, prep_last[IDX_W-1:5]} : prep_last[IDX_W-1:ELEM_SHIFT];
      assign prep_lane = prep_packed_reg ? prep_first_reg[4:0] :
          {{(5 - ELEM_SHIFT) {1'b0}}, prep_first_reg[ELEM_SHIFT-1:0]};
      assign prep_span_beats = span_bytes[CNT_W:5];
    end else begin : g_bound_raw
      assign prep_first_beat = prep_first_reg[IDX_W-1:ELEM_SHIFT];
      assign prep_last_beat  = prep_last[IDX_W-1:ELEM_SHIFT];
      assign prep_lane       = prep_first_reg[ELEM_SHIFT-1:0];
      assign prep_span_beats = 1'b0;
    end
  endgenerate

  always @(posedge clk) begin
    if (ctrl_rst) begin
      prep_valid_reg  <= 1'b0;
      bound_valid_reg <= 1'b0;
    end else if (!halt) begin
      if (prep_ready) begin
        prep_valid_reg <= range_out_valid;
      end
      if (bound_ready) begin
        bound_valid_reg <= prep_valid_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (range_pop) begin
      prep_ctx_reg     <= in_ctx;
      prep_packed_reg  <= in_packed;
      prep_first_reg   <= in_first;
      prep_count_reg   <= in_count;
      prep_span_reg    <= in_count - 1'b1;
      prep_items_reg   <= in_items;
      prep_release_reg <= in_release;
    end
    if (prep_valid_reg && bound_ready && !halt) begin
      bound_ctx_reg     <= prep_ctx_reg;
      bound_packed_reg  <= prep_packed_reg;
      bound_first_reg   <= prep_first_beat;
      bound_last_reg    <= prep_last_beat;
      bound_lane_reg    <= prep_lane;
      bound_count_reg   <= prep_count_reg;
      bound_items_reg   <= prep_items_reg;
      bound_span_reg    <= prep_span_beats;
      bound_release_reg <= prep_release_reg;
    end
  end

  // RUN OF BEATS
  // Ranges that share or abut the run's last beat extend it, so one burst serves several bags.
  reg              prev_valid_reg;
  reg              prev_ctx_reg;
  reg  [REL_W-1:0] run_next_reg;  // next beat to request
  reg  [REL_W-1:0] run_beat_reg;  // copy of run_next_reg for the address sums
  reg  [     58:0] run_base_reg;  // array base of the run's context, address bits 63:5
  reg  [     26:0] run_high_up_reg;  // run_base_reg[58:32] + 1
  wire             run_start;
  wire [REL_W-1:0] run_next_next;
  reg  [REL_W-1:0] run_end_reg;  // last beat of the run
  reg  [REL_W-1:0] run_after_reg;  // run_end_reg + 1
  wire             queue_in_ready;
  wire             bound_bare;
  wire             run_pending;
  wire             same_job;
  wire             share;
  wire             abut;
  wire             can_absorb;
  wire             issue_full;

  assign bound_bare = (bound_count_reg == {CNT_W{1'b0}});
  assign run_pending = (run_next_reg != run_after_reg);
  assign same_job = prev_valid_reg && (bound_ctx_reg == prev_ctx_reg);
  assign share = same_job && (bound_first_reg == run_end_reg);
  assign abut = same_job && (bound_first_reg == run_after_reg);
  assign can_absorb  = bound_valid_reg && !halt && queue_in_ready &&
                       (bound_bare || share || abut || !run_pending);
  assign absorb = can_absorb && !issue_full;

  // BURST ISSUE
  // The gap register lags the run by a cycle. It only grows on an absorb, so it is a safe lower
  // bound for a full burst, but a short burst waits until it is exact.
  reg  [ REL_W-1:0] gap_reg;
  reg  [ LEN_W-1:0] cap_reg;
  reg               issued_last_reg;
  reg               absorbed_last_reg;
  reg  [FREE_W-1:0] free_reg;
  reg               req1_valid_reg;
  reg  [ LEN_W-1:0] req1_len_reg;
  wire [       6:0] run_boundary_beat;
  wire [ LEN_W-1:0] to_boundary;
  wire              gap_covers_cap;
  wire              req1_free;
  wire              issue_short;
  wire              issue;
  wire [ LEN_W-1:0] issue_len;
  wire [ REL_W-1:0] run_next_full;
  wire [ REL_W-1:0] run_next_short;
  wire              release_beat;

  assign run_boundary_beat = run_base_reg[6:0] + run_next_reg[6:0];
  assign to_boundary = BOUNDARY_BEATS[LEN_W-1:0] - {1'b0, run_boundary_beat};
  assign gap_covers_cap = (gap_reg >= {{(REL_W - LEN_W) {1'b0}}, cap_reg});
  assign req1_free = !req1_valid_reg || !req_valid_reg || rd_req_ready;
  assign issue_full = !halt && !issued_last_reg && gap_covers_cap && req1_free &&
                      (gap_reg != {REL_W{1'b0}}) &&
                      (free_reg >= {{(FREE_W - LEN_W) {1'b0}}, cap_reg});
  assign issue_short = !halt && !issued_last_reg && !absorbed_last_reg && !can_absorb &&
                       !gap_covers_cap && (gap_reg != {REL_W{1'b0}}) && req1_free &&
                       (free_reg >= {{(FREE_W - LEN_W) {1'b0}}, gap_reg[LEN_W-1:0]});
  assign issue = issue_full || issue_short;
  assign issue_len = issue_full ? cap_reg : gap_reg[LEN_W-1:0];

  // Both sums are formed before the burst kind is known, to keep the adder off the issue path.
  assign run_next_full = run_next_reg + {{(REL_W - LEN_W) {1'b0}}, cap_reg};
  assign run_next_short = run_next_reg + {{(REL_W - LEN_W) {1'b0}}, gap_reg[LEN_W-1:0]};
  assign run_start = absorb && !bound_bare && !share && !abut;
  assign run_next_next = ctrl_rst ? {REL_W{1'b0}} : issue_full ? run_next_full :
      issue_short ? run_next_short : run_start ? bound_first_reg : run_next_reg;

  always @(posedge clk) begin
    run_next_reg <= run_next_next;
  end

  // The address sums read their own copy, which keeps the gap subtract's operand lightly loaded.
  (* keep *)
  always @(posedge clk) begin
    run_beat_reg <= run_next_next;
  end

  // A run's base is taken as it starts, and its upper half plus one a cycle later. No burst
  // issues in that cycle, because the gap register still holds the last run's zero gap.
  always @(posedge clk) begin
    if (run_start) begin
      run_base_reg <= ctx_addr[bound_ctx_reg*`VD_ADDR_W+5+:59];
    end
    run_high_up_reg <= run_base_reg[58:32] + 1'b1;
  end

  always @(posedge clk) begin
    if (ctrl_rst) begin
      prev_valid_reg    <= 1'b0;
      prev_ctx_reg      <= 1'b0;
      run_end_reg       <= {REL_W{1'b0}};
      run_after_reg     <= {REL_W{1'b0}};
      gap_reg           <= {REL_W{1'b0}};
      cap_reg           <= {LEN_W{1'b0}};
      issued_last_reg   <= 1'b0;
      absorbed_last_reg <= 1'b0;
    end else begin
      gap_reg           <= run_after_reg - run_next_reg;
      cap_reg           <= (to_boundary < MAX_LEN) ? to_boundary : MAX_LEN;
      issued_last_reg   <= issue;
      absorbed_last_reg <= absorb && !bound_bare;
      if (absorb) begin
        prev_valid_reg <= !bound_bare && !bound_release_reg;
        prev_ctx_reg   <= bound_ctx_reg;
        if (!bound_bare) begin
          run_end_reg   <= bound_last_reg;
          run_after_reg <= bound_last_reg + 1'b1;
        end
      end
    end
  end

  // SPACE
  always @(posedge clk) begin
    if (ctrl_rst) begin
      free_reg <= ALL_FREE;
    end else begin
      free_reg <= free_reg - (issue ? {{(FREE_W - LEN_W) {1'b0}}, issue_len} : {FREE_W{1'b0}}) +
          {{(FREE_W - 1) {1'b0}}, release_beat};
    end
  end

  // REQUEST STAGES
  // The first stage adds the beat to the base in 16-bit sections, the middle one with and
  // without a carry in, and the second stage only selects by the section carries.
  reg  [`VD_ADDR_W-1:0] req_addr_reg;
  reg  [           7:0] req_len_reg;
  reg  [          16:0] req1_low_reg;  // carry and address bits 20:5
  reg  [          16:0] req1_mid_reg;  // carry and address bits 36:21
  reg  [          16:0] req1_mid_up_reg;  // req1_mid_reg + 1
  reg  [          26:0] req1_high_reg;  // address bits 63:37
  reg  [          26:0] req1_high_up_reg;  // req1_high_reg + 1
  wire [          16:0] run_low_sum;
  wire [          16:0] run_mid_sum;
  wire [          16:0] run_mid_up;
  wire [          16:0] req1_mid;
  wire [          26:0] req1_high;
  wire                  req_load;

  assign run_low_sum = {1'b0, run_base_reg[15:0]} + {1'b0, run_beat_reg[15:0]};
  assign run_mid_sum = {1'b0, run_base_reg[31:16]} +
      {{(33 - REL_W) {1'b0}}, run_beat_reg[REL_W-1:16]};
  assign run_mid_up = {1'b0, run_base_reg[31:16]} +
      {{(33 - REL_W) {1'b0}}, run_beat_reg[REL_W-1:16]} + 17'd1;
  assign req1_mid = req1_low_reg[16] ? req1_mid_up_reg : req1_mid_reg;
  assign req1_high = req1_mid[16] ? req1_high_up_reg : req1_high_reg;
  assign req_load = req1_valid_reg && !halt && (!req_valid_reg || rd_req_ready);

  always @(posedge clk) begin
    if (ctrl_rst) begin
      req1_valid_reg <= 1'b0;
      req_valid_reg  <= 1'b0;
    end else begin
      if (abort) begin
        req1_valid_reg <= 1'b0;
      end else if (issue) begin
        req1_valid_reg <= 1'b1;
      end else if (req_load) begin
        req1_valid_reg <= 1'b0;
      end
      if (req_load) begin
        req_valid_reg <= 1'b1;
      end else if (rd_req_ready) begin
        req_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      req1_low_reg     <= run_low_sum;
      req1_mid_reg     <= run_mid_sum;
      req1_mid_up_reg  <= run_mid_up;
      req1_high_reg    <= run_base_reg[58:32];
      req1_high_up_reg <= run_high_up_reg;
      req1_len_reg     <= issue_len;
    end
    if (req_load) begin
      req_addr_reg <= {req1_high, req1_mid[15:0], req1_low_reg[15:0], 5'd0};
      req_len_reg  <= req1_len_reg - 1'b1;
    end
  end

  assign rd_req_valid = req_valid_reg;
  assign rd_req_addr  = req_addr_reg;
  assign rd_req_len   = req_len_reg;

  // BEATS IN FLIGHT
  wire              req_done;
  wire [FREE_W-1:0] outstanding_next;

  assign req_done = rd_req_valid && rd_req_ready;
  assign outstanding_next = ctrl_rst ? {FREE_W{1'b0}} : outstanding_reg +
      (req_done ? {{(FREE_W - 8) {1'b0}}, req_len_reg} + 1'b1 : {FREE_W{1'b0}}) -
      {{(FREE_W - 1) {1'b0}}, rd_resp_valid};

  always @(posedge clk) begin
    outstanding_reg <= outstanding_next;
  end

  // BEAT BUFFER
  // The buffer is written in every cycle with a read outstanding, at the slot the next beat
  // takes, and read in every cycle the unpacker is active, at its head. Both requests are then
  // known a cycle ahead and come from flops, one copy for each group of macros. A cycle without
  // a beat writes the response register's old word into that free slot, and the beat overwrites
  // it. A read that no emit asked for is never used.
  reg  [       COPIES-1:0] beat_wr_en_reg;
  reg  [COPIES*SLOT_W-1:0] beat_wr_slot_reg;
  reg  [       COPIES-1:0] beat_rd_en_reg;
  reg  [COPIES*SLOT_W-1:0] beat_rd_slot_reg;
  reg  [       SLOT_W-1:0] write_slot_reg;
  reg  [       FREE_W-1:0] avail_reg;  // beats landed and not yet released
  reg  [       SLOT_W-1:0] head_reg;
  wire                     emit;
  wire                     active_next;
  wire [       SLOT_W-1:0] write_slot_next;
  wire [       SLOT_W-1:0] head_next;
  wire [       BEAT_W-1:0] beat_rd_data;

  assign write_slot_next = ctrl_rst ? {SLOT_W{1'b0}} : write_slot_reg + {{(SLOT_W - 1) {1'b0}},
      rd_resp_valid};

  // BUFFER WRITE COPIES
  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_wr_en_reg <= {COPIES{1'b0}};
    end else begin
      beat_wr_en_reg <= {COPIES{outstanding_next != {FREE_W{1'b0}}}};
    end
    beat_wr_slot_reg <= {COPIES{write_slot_next}};
  end

  // BUFFER READ COPIES
  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_rd_en_reg <= {COPIES{1'b0}};
    end else begin
      beat_rd_en_reg <= {COPIES{active_next}};
    end
    beat_rd_slot_reg <= {COPIES{head_next}};
  end

  vd_ram_1r1w #(
      .WIDTH (BEAT_W),
      .DEPTH (BUF_BEATS),
      .COPIES(COPIES)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (beat_wr_en_reg),
      .wr_addr(beat_wr_slot_reg),
      .wr_data({rd_resp_err, rd_resp_data}),
      .rd_en  (beat_rd_en_reg),
      .rd_addr(beat_rd_slot_reg),
      .rd_data(beat_rd_data)
  );

  always @(posedge clk) begin
    write_slot_reg <= write_slot_next;
    if (ctrl_rst) begin
      avail_reg <= {FREE_W{1'b0}};
    end else begin
      avail_reg <= avail_reg + {{(FREE_W - 1) {1'b0}}, rd_resp_valid} -
          {{(FREE_W - 1) {1'b0}}, release_beat};
    end
  end

  // RANGE QUEUE
  wire                                 queue_out_valid;
  wire [                  QUEUE_W-1:0] queue_out_data;
  wire                                 load;
  wire [$clog2(QUEUE_DEPTH + 1) - 1:0] queue_count;
  wire                                 queue_share;
  wire                                 queue_packed;
  wire [                   LANE_W-1:0] queue_lane;
  wire [                    CNT_W-1:0] queue_elems;
  wire [                   ITEM_W-1:0] queue_items;
  wire [                   SPAN_W-1:0] queue_span;
  wire                                 queue_release;
  wire                                 queue_bare;
  wire                                 queue_quiet;  // nothing to unpack
  wire [                    CNT_W-1:0] queue_beats;  // beats a packed range sends

  vd_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear_now),
      .in_valid(absorb),
      .in_ready(queue_in_ready),
      .in_data({
        share,
        bound_packed_reg,
        bound_lane_reg,
        bound_count_reg,
        bound_items_reg,
        bound_span_reg,
        bound_release_reg
      }),
      .out_valid(queue_out_valid),
      .out_ready(load),
      .out_data(queue_out_data),
      .count(queue_count)
  );

  assign {queue_share, queue_packed, queue_lane, queue_elems, queue_items, queue_span,
          queue_release} = queue_out_data;
  assign queue_bare = (queue_elems == {CNT_W{1'b0}});

  // A shared first beat went to the decoder with the previous range.
  generate
    if (PACKED) begin : g_beats_packed
      assign queue_beats = {{(CNT_W - SPAN_W) {1'b0}}, queue_span} +
          {{(CNT_W - 1) {1'b0}}, !queue_share};
      assign queue_quiet = queue_bare ||
          (queue_packed && queue_share && (queue_span == {SPAN_W{1'b0}}));
      assign rec_lane = queue_lane;
      assign rec_items = queue_items;
    end else begin : g_beats_raw
      assign queue_beats = {CNT_W{1'b0}};
      assign queue_quiet = queue_bare;
      assign rec_lane = 5'd0;
      assign rec_items = {`VD_LEN_W{1'b0}};
      // A raw stream has no packed ranges.
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_queue = ^{queue_lane, queue_items, queue_span, rec_ready, beat_room};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // UNPACKER
  // The beat of a raw range's last element is held until the next range shows whether it starts
  // there. A packed range hands each beat to the decoder, which keeps its own copy, and releases
  // it at once.
  reg                     active_reg;
  reg                     holding_reg;
  reg                     packed_reg;  // the range being unpacked is packed
  reg  [  ELEM_SHIFT-1:0] lane_reg;
  reg  [       CNT_W-1:0] remaining_reg;
  reg                     release_cur_reg;
  reg                     unpack_valid_reg;
  reg                     unpack_packed_reg;
  reg  [  ELEM_SHIFT-1:0] unpack_lane_reg;
  wire [ELEM_COUNT_W-1:0] elem_count;
  wire                    credit;
  wire                    beat_credit;
  wire                    emit_last;
  wire                    emit_wrap;
  wire                    emit_pass;
  wire                    hold_now;
  wire                    load_release;

  assign credit = ({1'b0, elem_count} + {{ELEM_COUNT_W{1'b0}}, unpack_valid_reg}) < ELEM_DEPTH;
  assign beat_credit = (beat_room > {{(ROOM_W - 1) {1'b0}}, unpack_valid_reg && unpack_packed_reg});
  assign emit = active_reg && !halt && (avail_reg != {FREE_W{1'b0}}) &&
      (packed_reg ? beat_credit : credit);
  assign emit_last = emit && (remaining_reg == {{(CNT_W - 1) {1'b0}}, 1'b1});
  assign emit_wrap = emit && !packed_reg && !emit_last && (lane_reg == LANES - 1);
  assign emit_pass = emit && packed_reg;
  assign hold_now = holding_reg || (emit_last && !release_cur_reg && !packed_reg);
  assign load = queue_out_valid && !halt && (!active_reg || emit_last) &&
      (!queue_packed || rec_ready);
  assign load_release = load && hold_now && (queue_bare || !queue_share);
  assign release_beat = emit_pass || emit_wrap || (emit_last && release_cur_reg && !packed_reg) ||
      load_release;
  assign head_next = ctrl_rst ? {SLOT_W{1'b0}} : head_reg + {{(SLOT_W - 1) {1'b0}}, release_beat};
  assign active_next = !ctrl_rst && (load ? !queue_quiet : active_reg && !emit_last);

  always @(posedge clk) begin
    head_reg   <= head_next;
    active_reg <= active_next;
  end

  always @(posedge clk) begin
    if (ctrl_rst) begin
      holding_reg       <= 1'b0;
      packed_reg        <= 1'b0;
      lane_reg          <= {ELEM_SHIFT{1'b0}};
      remaining_reg     <= {CNT_W{1'b0}};
      release_cur_reg   <= 1'b0;
      unpack_valid_reg  <= 1'b0;
      unpack_packed_reg <= 1'b0;
    end else begin
      unpack_valid_reg <= emit;
      if (emit) begin
        unpack_packed_reg <= packed_reg;
      end
      if (load) begin
        holding_reg     <= 1'b0;
        packed_reg      <= queue_packed;
        lane_reg        <= queue_lane[ELEM_SHIFT-1:0];
        remaining_reg   <= queue_packed ? queue_beats : queue_elems;
        release_cur_reg <= queue_release;
      end else if (emit) begin
        lane_reg      <= lane_reg + 1'b1;
        remaining_reg <= remaining_reg - 1'b1;
        if (emit_last) begin
          holding_reg <= !release_cur_reg && !packed_reg;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      unpack_lane_reg <= lane_reg;
    end
  end

  // RECORDS AND BEATS
  assign rec_valid  = load && queue_packed && !queue_bare;
  assign rec_bytes  = queue_elems;
  assign rec_shared = queue_share;
  assign beat_valid = unpack_valid_reg && unpack_packed_reg;
  assign beat_data  = beat_rd_data[`VD_BUSDATA_W-1:0];
  assign beat_err   = beat_rd_data[BEAT_W-1];

  // ELEMENT QUEUE
  wire              elem_out_valid;
  // The credit keeps the queue from filling, and the assertions check the flag.
  /* verilator lint_off UNUSEDSIGNAL */
  wire              elem_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ELEM_W-1:0] lane_data;
  wire [  ELEM_W:0] elem_out_data;

  assign lane_data = beat_rd_data[unpack_lane_reg*ELEM_W+:ELEM_W];

  vd_fifo #(
      .WIDTH(ELEM_W + 1),
      .DEPTH(ELEM_DEPTH)
  ) u_elem_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear_now),
      .in_valid (unpack_valid_reg && !unpack_packed_reg),
      .in_ready (elem_in_ready),
      .in_data  ({beat_rd_data[BEAT_W-1], lane_data}),
      .out_valid(elem_out_valid),
      .out_ready(elem_ready),
      .out_data (elem_out_data),
      .count    (elem_count)
  );

  assign elem_valid = elem_out_valid && !abort_reg;
  assign elem_err = elem_out_data[ELEM_W];
  assign elem_data = elem_out_data[ELEM_W-1:0];

  assign idle = !abort_reg && (range_fifo_count == {RANGE_COUNT_W{1'b0}}) &&
      !prep_valid_reg && !bound_valid_reg && !run_pending && (queue_count == {$clog2(
      QUEUE_DEPTH + 1
  ) {1'b0}}) && !active_reg && !holding_reg && !req1_valid_reg && !req_valid_reg &&
      (outstanding_reg == {FREE_W{1'b0}}) && (free_reg == ALL_FREE) && !elem_out_valid &&
      !unpack_valid_reg;

endmodule
