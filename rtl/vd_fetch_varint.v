// Delta-varint decoder of packed ID streams: bag records and beats to ID items.
`include "vd_defines.vh"

module vd_fetch_varint #(
    parameter SLOTS     = 4,  // window beats, a power of two
    parameter REC_DEPTH = 4,
    parameter OUT_DEPTH = 8
) (
    input  wire                     clk,
    input  wire                     rst_n,
    /* verilator lint_off SYMRSVDWORD */
    // The name is fixed by the top level.
    input  wire                     abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                     idle,
    input  wire                     rec_valid,   // push
    output wire                     rec_ready,
    input  wire [              4:0] rec_lane,    // first byte in its beat
    input  wire [  `VD_BYTES_W-1:0] rec_bytes,
    input  wire [    `VD_LEN_W-1:0] rec_items,
    input  wire                     rec_shared,  // first beat is the previous record's last
    input  wire                     beat_valid,  // push
    output wire [  $clog2(SLOTS):0] beat_room,
    input  wire [`VD_BUSDATA_W-1:0] beat_data,
    input  wire                     beat_err,
    output wire                     dec_valid,
    input  wire                     dec_ready,
    output wire [    `VD_KEY_W-1:0] dec_key,
    output wire [  `VD_IFLAG_W-1:0] dec_flag
);

  localparam SLOT_W = $clog2(SLOTS);
  localparam POS_W = SLOT_W + 5;  // byte of the window
  localparam WIN_BYTES = SLOTS * 32;
  localparam LOOK = `VD_MAX_VARINT + 1;  // a varint and the byte after it
  localparam REC_W = 5 + `VD_BYTES_W + `VD_LEN_W + 1;
  localparam OUT_W = `VD_KEY_W + `VD_IFLAG_W;
  localparam OWED_W = $clog2(OUT_DEPTH + 1);
  localparam [`VD_IFLAG_W-1:0] FLAG_NONE = {`VD_IFLAG_W{1'b0}};
  localparam [`VD_IFLAG_W-1:0] FLAG_FETCH = 1 << `VD_IFLAG_FETCH;
  localparam [`VD_IFLAG_W-1:0] FLAG_BAD = 1 << `VD_IFLAG_BAD_IDS;
  localparam [SLOT_W:0] ALL_SLOTS = SLOTS;
  localparam CONT_COPIES = 2;  // pointer copies for the continuation shift
  localparam CONT_GROUP = `VD_MAX_VARINT / CONT_COPIES;

  // RECORDS
  wire                               next_valid;
  wire                               next_take;
  wire [                  REC_W-1:0] next_data;
  wire [                        4:0] next_lane;
  wire [            `VD_BYTES_W-1:0] next_bytes;
  wire [              `VD_LEN_W-1:0] next_items;
  wire                               next_shared;
  // The stream pushes only while there is room, and the assertions check the flag.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(REC_DEPTH + 1) - 1:0] rec_count;
  /* verilator lint_on UNUSEDSIGNAL */

  vd_fifo #(
      .WIDTH(REC_W),
      .DEPTH(REC_DEPTH)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abort),
      .in_valid (rec_valid && !abort),
      .in_ready (rec_ready),
      .in_data  ({rec_lane, rec_bytes, rec_items, rec_shared}),
      .out_valid(next_valid),
      .out_ready(next_take),
      .out_data (next_data),
      .count    (rec_count)
  );

  assign {next_lane, next_bytes, next_items, next_shared} = next_data;

  // WINDOW
  // Beats enter in stream order at the slot after the last loaded one. The oldest slot is kept
  // until the pointer has left it, and the slot of a bag's last byte until the next bag starts,
  // because that bag may start in the same beat.
  reg  [8*WIN_BYTES-1:0] window_reg;
  reg  [      SLOTS-1:0] slot_err_reg;
  reg  [     SLOT_W-1:0] head_slot_reg;  // oldest kept slot
  reg  [       SLOT_W:0] loaded_reg;  // slots loaded from the oldest on
  reg                    retain_reg;  // a bag's last slot is kept
  wire [     SLOT_W-1:0] fill_slot;
  wire [     SLOT_W-1:0] keep_slot;
  wire                   drop;

  assign fill_slot = head_slot_reg + loaded_reg[SLOT_W-1:0];
  assign beat_room = ALL_SLOTS - loaded_reg;

  always @(posedge clk) begin
    if (beat_valid) begin
      window_reg[fill_slot*256+:256] <= beat_data;
      slot_err_reg[fill_slot]        <= beat_err;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      head_slot_reg <= {SLOT_W{1'b0}};
      loaded_reg    <= {(SLOT_W + 1) {1'b0}};
    end else begin
      head_slot_reg <= head_slot_reg + {{(SLOT_W - 1) {1'b0}}, drop};
      loaded_reg    <= loaded_reg + {{SLOT_W{1'b0}}, beat_valid} - {{SLOT_W{1'b0}}, drop};
    end
  end

  // POINTER LOOP
  // One step a cycle. A good bag decodes one varint from the pointer, stopping at the first byte
  // with a clear continuation bit, an error or the bag's last byte, and at most ten bytes on. A
  // decided bag issues one flagged item and skips up to the end of the pointer's beat.
  reg                    bag_reg;  // a bag is loaded
  reg                    decided_reg;  // an event decided the bag
  reg  [      POS_W-1:0] ptr_reg;
  reg  [      POS_W-1:0] ptr_check_reg;  // copy for the error flags and loaded slots
  reg  [      POS_W-1:0] ptr_data_reg;  // copy for the data bytes
  reg  [      POS_W-1:0] ptr_next;
  reg  [`VD_BYTES_W-1:0] left_reg;  // bytes of the bag from the pointer on
  reg  [  `VD_LEN_W-1:0] items_reg;  // items still to issue
  reg  [      POS_W-1:0] end_reg;  // the bag's last byte
  reg                    first_reg;  // next item is the bag's first
  reg  [`VD_IFLAG_W-1:0] kind_reg;  // flag of a decided bag's later items
  reg  [     OWED_W-1:0] owed_reg;  // items issued and not yet taken
  wire                   credit;
  wire [     SLOT_W-1:0] ptr_slot;
  wire [     SLOT_W-1:0] check_slot;
  wire [     SLOT_W-1:0] end_slot;
  wire [     SLOT_W-1:0] ptr_rank;
  wire                   here_loaded;
  wire                   next_loaded;
  wire                   last_item;
  wire [            3:0] left_small;  // bytes left, up to 15
  wire [            3:0] look_need;
  wire [            3:0] need;
  wire [            5:0] need_end;
  wire                   data_ok;

  assign credit = (owed_reg < OUT_DEPTH[OWED_W-1:0]);
  assign ptr_slot = ptr_reg[POS_W-1:5];
  assign end_slot = end_reg[POS_W-1:5];
  assign check_slot = ptr_check_reg[POS_W-1:5];
  assign ptr_rank = check_slot - head_slot_reg;
  assign here_loaded = ({1'b0, ptr_rank} < loaded_reg);
  assign next_loaded = ({1'b0, ptr_rank} + 1'b1 < loaded_reg);
  assign last_item = (items_reg == {{(`VD_LEN_W - 1) {1'b0}}, 1'b1});

  // The last item also looks at the byte after its varint, which decides a leftover's flag.
  assign left_small = (left_reg[`VD_BYTES_W-1:4] == {(`VD_BYTES_W - 4) {1'b0}}) ? left_reg[3:0] :
      4'd15;
  assign look_need = last_item ? 4'd11 : 4'd10;
  assign need = (left_small < look_need) ? left_small : look_need;
  assign need_end = {1'b0, ptr_check_reg[4:0]} + {2'd0, need};
  assign data_ok = here_loaded && ((need_end <= 6'd32) || next_loaded);

  // LOOKAHEAD BYTES
  // The loop takes the continuation bits by shifts of the window's bit 7s, and the error flags of
  // the pointer's beat and the next. Each half of the continuation bits, the flags and the data
  // bytes read their own copy of the pointer, which keeps every copy lightly loaded.
  wire [       WIN_BYTES-1:0] cont_all;
  wire [  `VD_MAX_VARINT-1:0] cont;
  wire [`VD_MAX_VARINT*8-1:0] look_byte;
  wire [            LOOK-1:0] look_err;
  wire                        err_here;
  wire                        err_next;

  reg  [           POS_W-1:0] ptr_cont_reg[0:CONT_COPIES-1];  // copies for the continuation bits

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < WIN_BYTES; byte_index = byte_index + 1) begin : g_cont
      assign cont_all[byte_index] = window_reg[byte_index*8+7];
    end
  endgenerate

  genvar copy;
  generate
    for (copy = 0; copy < CONT_COPIES; copy = copy + 1) begin : g_cont_copy
      // Only the bits of the copy's group are used.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [2*WIN_BYTES-1:0] shifted = {cont_all, cont_all} >> ptr_cont_reg[copy];
      /* verilator lint_on UNUSEDSIGNAL */

      (* keep *)
      always @(posedge clk) begin
        ptr_cont_reg[copy] <= ptr_next;
      end

      assign cont[copy*CONT_GROUP+:CONT_GROUP] = shifted[copy*CONT_GROUP+:CONT_GROUP];
    end
  endgenerate

  assign err_here = slot_err_reg[check_slot];
  assign err_next = slot_err_reg[check_slot+1'b1];

  generate
    for (byte_index = 0; byte_index < LOOK; byte_index = byte_index + 1) begin : g_look
      if (byte_index == 0) begin : g_here
        assign look_err[byte_index] = err_here;
      end else begin : g_after
        localparam integer NEXT_FROM_INT = 32 - byte_index;
        localparam [4:0] NEXT_FROM = NEXT_FROM_INT[4:0];  // first lane whose byte is in the next beat

        assign look_err[byte_index] = (ptr_check_reg[4:0] >= NEXT_FROM) ? err_next : err_here;
      end
      if (byte_index < `VD_MAX_VARINT) begin : g_data
        wire [POS_W-1:0] position = ptr_data_reg + byte_index[POS_W-1:0];

        assign look_byte[byte_index*8+:8] = window_reg[position*8+:8];
      end
    end
  endgenerate

  // STOP PICK
  wire [`VD_MAX_VARINT-1:0] mark;  // the bag's last byte
  wire [`VD_MAX_VARINT-2:0] stop;  // the tenth byte ends a varint anyway
  wire [`VD_MAX_VARINT-1:0] reach;  // no stop before this byte
  wire [`VD_MAX_VARINT-1:0] pick;
  wire                      at_end;
  wire                      stop_err;
  wire                      stop_cont;
  wire                      tenth_bad;
  wire                      after_err;
  wire                      broken;
  wire [         POS_W-1:0] ptr_pick;
  wire [   `VD_BYTES_W-1:0] left_pick;

  genvar stop_index;
  generate
    for (stop_index = 0; stop_index < `VD_MAX_VARINT; stop_index = stop_index + 1) begin : g_stop
      localparam [`VD_BYTES_W-1:0] BYTES_TO_END = stop_index + 1;

      assign mark[stop_index] = (left_reg == BYTES_TO_END);
      if (stop_index < `VD_MAX_VARINT - 1) begin : g_stop_bit
        assign stop[stop_index] = look_err[stop_index] || !cont[stop_index] || mark[stop_index];
      end
      if (stop_index == 0) begin : g_first
        assign reach[stop_index] = 1'b1;
      end else begin : g_later
        assign reach[stop_index] = !(|stop[stop_index-1:0]);
      end
    end
  endgenerate

  // Ten bytes without a stop end the varint at the tenth, which then breaks it.
  assign pick = {reach[`VD_MAX_VARINT-1], reach[`VD_MAX_VARINT-2:0] & stop[`VD_MAX_VARINT-2:0]};
  assign at_end = |(reach & mark);
  assign stop_err = |(pick & look_err[`VD_MAX_VARINT-1:0]);
  assign stop_cont = |(pick & cont);
  assign tenth_bad = pick[`VD_MAX_VARINT-1] && (look_byte[(`VD_MAX_VARINT-1)*8+1+:6] != 6'd0);
  assign after_err = |(pick & look_err[LOOK-1:1]);
  assign broken = stop_err || stop_cont || tenth_bad;

  // Every step's sums come from the registers, and the pick only selects.
  reg     [      POS_W-1:0] ptr_sum;
  reg     [`VD_BYTES_W-1:0] left_sum;
  integer                   step;

  always @(*) begin
    ptr_sum  = {POS_W{1'b0}};
    left_sum = {`VD_BYTES_W{1'b0}};
    for (step = 0; step < `VD_MAX_VARINT; step = step + 1) begin
      ptr_sum = ptr_sum | ({POS_W{pick[step]}} & (ptr_reg + step[POS_W-1:0] + 1'b1));
      left_sum = left_sum | ({`VD_BYTES_W{pick[step]}} & (left_reg - step[`VD_BYTES_W-1:0] - 1'b1));
    end
  end

  assign ptr_pick  = ptr_sum;
  assign left_pick = left_sum;

  // STEPS
  // A bag whose last varint ends at its last byte hands over to the next in the same step when
  // the next starts at the byte after, as adjacent ranges do, so the pointer moves as for any
  // varint. Any other start is loaded in the next cycle. The pick reaches each register through
  // its last select only.
  wire                   varint_go;
  wire                   fill_go;
  wire                   skip_go;
  wire [            5:0] slot_rest;
  wire                   skip_all;
  wire                   items_end;
  wire                   bytes_end;
  wire                   take_ready;  // the next record may follow the last varint at once
  wire                   varint_take;
  wire                   varint_end;
  wire                   decided_end;
  wire                   bag_done;
  wire                   idle_take;  // a record taken with no varint this cycle
  wire                   next_decided;
  wire [      POS_W-1:0] next_start;
  wire [      POS_W-1:0] next_end;
  wire [`VD_IFLAG_W-1:0] varint_flag;

  assign varint_go = bag_reg && !decided_reg && data_ok && credit && !abort;
  assign fill_go = bag_reg && decided_reg && (items_reg != {`VD_LEN_W{1'b0}}) && credit && !abort;
  assign skip_go = bag_reg && decided_reg && (left_reg != {`VD_BYTES_W{1'b0}}) && here_loaded &&
      !abort;
  assign slot_rest = 6'd32 - {1'b0, ptr_reg[4:0]};
  assign skip_all = (left_reg <= {{(`VD_BYTES_W - 6) {1'b0}}, slot_rest});
  assign items_end = (items_reg == {`VD_LEN_W{1'b0}}) || (last_item && fill_go);
  assign bytes_end = (left_reg == {`VD_BYTES_W{1'b0}}) || (skip_go && skip_all);
  assign next_start = {next_shared ? end_slot : end_slot + 1'b1, next_lane};
  assign next_end = next_start + next_bytes[POS_W-1:0] - 1'b1;
  assign next_decided = (next_items == {`VD_LEN_W{1'b0}}) || (next_bytes == {`VD_BYTES_W{1'b0}});
  assign take_ready = last_item && next_valid && (next_start == end_reg + 1'b1);
  assign varint_take = varint_go && at_end && take_ready;
  assign varint_end = varint_go && at_end && last_item;
  assign decided_end = bag_reg && decided_reg && items_end && bytes_end && !abort;
  assign bag_done = varint_end || decided_end;
  assign idle_take = next_valid && !abort && (!bag_reg || decided_end);
  assign next_take = idle_take || varint_take;

  // The first event in byte order flags its item: an error byte, a tenth byte above 0x01 or a
  // varint cut off by the bag's end. After the last varint, the first byte left decides.
  assign varint_flag[`VD_IFLAG_FETCH] = stop_err || (!broken && last_item && !at_end && after_err);
  assign varint_flag[`VD_IFLAG_BAD_IDS] = (!stop_err && (stop_cont || tenth_bad)) ||
      (!broken && last_item && !at_end && !after_err);

  // LOOP REGISTERS
  reg                   bag_next;
  reg                   decided_next;
  reg                   retain_next;
  reg [      POS_W-1:0] end_next;
  reg [`VD_BYTES_W-1:0] left_next;
  reg [  `VD_LEN_W-1:0] items_next;
  reg                   first_next;
  reg [`VD_IFLAG_W-1:0] kind_next;

  always @(*) begin
    bag_next     = bag_reg;
    decided_next = decided_reg;
    retain_next  = retain_reg;
    end_next     = end_reg;
    left_next    = left_reg;
    items_next   = items_reg;
    first_next   = first_reg;
    kind_next    = kind_reg;
    ptr_next     = ptr_reg;
    if (!rst_n || abort) begin
      bag_next     = 1'b0;
      decided_next = 1'b0;
      retain_next  = 1'b0;
      end_next     = {POS_W{1'b1}};
      left_next    = {`VD_BYTES_W{1'b0}};
      items_next   = {`VD_LEN_W{1'b0}};
      first_next   = 1'b0;
      kind_next    = FLAG_NONE;
      ptr_next     = {POS_W{1'b0}};
    end else if (varint_go) begin
      // A break, a byte left after the last varint or a range ended early decides the bag. A
      // missing varint flags BAD_IDS.
      bag_next     = !varint_end || varint_take;
      decided_next = varint_take ? next_decided : (broken || last_item || at_end);
      end_next     = varint_take ? next_end : end_reg;
      left_next    = varint_take ? next_bytes : left_pick;
      items_next   = varint_take ? next_items : items_reg - 1'b1;
      first_next   = varint_take;
      kind_next    = stop_err ? FLAG_FETCH : FLAG_BAD;
      ptr_next     = ptr_pick;
    end else if (idle_take) begin
      bag_next     = 1'b1;
      decided_next = next_decided;
      retain_next  = 1'b1;
      end_next     = next_end;
      left_next    = next_bytes;
      items_next   = next_items;
      first_next   = 1'b1;
      kind_next    = FLAG_BAD;
      ptr_next     = next_start;
    end else if (bag_done) begin
      bag_next = 1'b0;
    end else begin
      if (fill_go) begin
        items_next = items_reg - 1'b1;
        first_next = 1'b0;
      end
      if (skip_go) begin
        left_next = skip_all ? {`VD_BYTES_W{1'b0}} :
            left_reg - {{(`VD_BYTES_W - 6) {1'b0}}, slot_rest};
        ptr_next = skip_all ? ptr_reg + left_reg[POS_W-1:0] : {ptr_slot + 1'b1, 5'd0};
      end
    end
  end

  always @(posedge clk) begin
    bag_reg     <= bag_next;
    decided_reg <= decided_next;
    retain_reg  <= retain_next;
    end_reg     <= end_next;
    left_reg    <= left_next;
    items_reg   <= items_next;
    first_reg   <= first_next;
    kind_reg    <= kind_next;
    ptr_reg     <= ptr_next;
  end

  // POINTER COPIES
  // Each copy is loaded like ptr_reg and written in its own keep block, so that synthesis does
  // not join the equal registers back into one with every load of the pointer. The copies for
  // the continuation bits are written with their shifts.
  (* keep *)
  always @(posedge clk) begin
    ptr_check_reg <= ptr_next;
  end

  (* keep *)
  always @(posedge clk) begin
    ptr_data_reg <= ptr_next;
  end

  // SLOT RELEASE
  // From registers only, one slot a cycle, which keeps the release off the loop.
  assign keep_slot = (bag_reg && (left_reg != {`VD_BYTES_W{1'b0}})) ? ptr_slot :
      retain_reg ? end_slot : head_slot_reg;
  assign drop = (head_slot_reg != keep_slot) && !abort;

  // ITEM TOKENS
  reg                         tok_valid_reg;
  reg                         tok_first_reg;
  reg  [     `VD_IFLAG_W-1:0] tok_flag_reg;
  reg  [`VD_MAX_VARINT*8-1:0] tok_bytes_reg;
  wire                        tok_go;

  assign tok_go = varint_go || fill_go;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      tok_valid_reg <= 1'b0;
    end else begin
      tok_valid_reg <= tok_go;
    end
  end

  // Bytes past the varint are masked here, so the gather only shifts. The token registers load
  // in every cycle and count only with tok_valid_reg, which keeps the step's enable lightly
  // loaded. A flagged item's key carries no data.
  genvar mask_index;
  generate
    for (mask_index = 0; mask_index < `VD_MAX_VARINT; mask_index = mask_index + 1) begin : g_mask
      always @(posedge clk) begin
        tok_bytes_reg[mask_index*8+:8] <= reach[mask_index] ? look_byte[mask_index*8+:8] : 8'd0;
      end
    end
  endgenerate

  always @(posedge clk) begin
    tok_first_reg <= first_reg;
    tok_flag_reg  <= decided_reg ? kind_reg : varint_flag;
  end

  // GATHER AND ZIGZAG
  reg                       delta_valid_reg;
  reg                       delta_first_reg;
  reg     [`VD_IFLAG_W-1:0] delta_flag_reg;
  reg     [  `VD_KEY_W-1:0] delta_reg;
  reg     [  `VD_KEY_W-1:0] value;
  integer                   group;

  always @(*) begin
    value = {`VD_KEY_W{1'b0}};
    for (group = 0; group < `VD_MAX_VARINT; group = group + 1) begin
      value = value | ({{(`VD_KEY_W - 7) {1'b0}}, tok_bytes_reg[group*8+:7]} << (7 * group));
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      delta_valid_reg <= 1'b0;
    end else begin
      delta_valid_reg <= tok_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (tok_valid_reg) begin
      delta_first_reg <= tok_first_reg;
      delta_flag_reg  <= tok_flag_reg;
      delta_reg       <= {1'b0, value[`VD_KEY_W-1:1]} ^ {`VD_KEY_W{value[0]}};
    end
  end

  // RUNNING SUM
  // The 64-bit sum is split in two 32-bit halves a cycle apart, each a loop of one add.
  reg                    low_valid_reg;
  reg                    low_first_reg;
  reg  [`VD_IFLAG_W-1:0] low_flag_reg;
  reg  [           31:0] low_sum_reg;
  reg                    low_carry_reg;
  reg  [           31:0] low_high_delta_reg;  // upper half of the delta
  reg                    high_valid_reg;
  reg  [`VD_IFLAG_W-1:0] high_flag_reg;
  reg  [           31:0] high_sum_reg;
  reg  [           31:0] high_low_reg;  // lower half of the sum
  wire [           16:0] low_low;
  wire [           16:0] low_high;
  wire [           16:0] low_high_up;
  wire [           32:0] low_add;
  wire [           32:0] low_next;
  wire [           16:0] high_low;
  wire [           15:0] high_high;
  wire [           15:0] high_high_up;
  wire [           31:0] high_add;
  wire [           31:0] high_next;

  // Each half adds two 16-bit sections, the upper one with and without a carry in, so no carry
  // runs further than 16 bits. A bag's first item takes its delta alone, selected after the add
  // so that the adders start from flops.
  assign low_low = {1'b0, low_sum_reg[15:0]} + {1'b0, delta_reg[15:0]};
  assign low_high = {1'b0, low_sum_reg[31:16]} + {1'b0, delta_reg[31:16]};
  assign low_high_up = {1'b0, low_sum_reg[31:16]} + {1'b0, delta_reg[31:16]} + 17'd1;
  assign low_add = {low_low[16] ? low_high_up : low_high, low_low[15:0]};
  assign low_next = delta_first_reg ? {1'b0, delta_reg[31:0]} : low_add;
  assign high_low = {1'b0, high_sum_reg[15:0]} + {1'b0, low_high_delta_reg[15:0]} +
      {16'd0, low_carry_reg};
  assign high_high = high_sum_reg[31:16] + low_high_delta_reg[31:16];
  assign high_high_up = high_sum_reg[31:16] + low_high_delta_reg[31:16] + 16'd1;
  assign high_add = {high_low[16] ? high_high_up : high_high, high_low[15:0]};
  assign high_next = low_first_reg ? low_high_delta_reg : high_add;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      low_valid_reg  <= 1'b0;
      high_valid_reg <= 1'b0;
    end else begin
      low_valid_reg  <= delta_valid_reg;
      high_valid_reg <= low_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (delta_valid_reg) begin
      low_first_reg      <= delta_first_reg;
      low_flag_reg       <= delta_flag_reg;
      low_sum_reg        <= low_next[31:0];
      low_carry_reg      <= low_next[32];
      low_high_delta_reg <= delta_reg[63:32];
    end
    if (low_valid_reg) begin
      high_flag_reg <= low_flag_reg;
      high_sum_reg  <= high_next;
      high_low_reg  <= low_sum_reg;
    end
  end

  // OUTPUT QUEUE
  // Issue takes a credit, so the queue never fills.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                               out_in_ready;
  wire [$clog2(OUT_DEPTH + 1) - 1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                  OUT_W-1:0] out_data;
  wire                               out_take;

  vd_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_items (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abort),
      .in_valid (high_valid_reg),
      .in_ready (out_in_ready),
      .in_data  ({high_sum_reg, high_low_reg, high_flag_reg}),
      .out_valid(dec_valid),
      .out_ready(dec_ready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign {dec_key, dec_flag} = out_data;
  assign out_take = dec_valid && dec_ready;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      owed_reg <= {OWED_W{1'b0}};
    end else begin
      owed_reg <= owed_reg + {{(OWED_W - 1) {1'b0}}, tok_go} - {{(OWED_W - 1) {1'b0}}, out_take};
    end
  end

  assign idle = !bag_reg && !next_valid && (owed_reg == {OWED_W{1'b0}});

endmodule
