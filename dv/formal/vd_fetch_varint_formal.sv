// Formal harness of the varint decoder against a shadow record book.
`include "vd_defines.vh"

module vd_fetch_varint_formal #(
    parameter SLOTS     = 4,
    parameter REC_DEPTH = 2,
    parameter OUT_DEPTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire abort,

    input wire                     rec_valid,
    input wire [              4:0] rec_lane,
    input wire [  `VD_BYTES_W-1:0] rec_bytes,
    input wire [    `VD_LEN_W-1:0] rec_items,
    input wire                     rec_shared,
    input wire                     beat_valid,
    input wire [`VD_BUSDATA_W-1:0] beat_data,
    input wire                     beat_err,
    input wire                     dec_ready
);

  localparam SLOT_W = $clog2(SLOTS);
  localparam POS_W = SLOT_W + 5;
  localparam [SLOT_W:0] ALL_SLOTS = SLOTS;
  localparam COUNT_W = 16;

  // DESIGN
  wire                   idle;
  wire                   rec_ready;
  wire [       SLOT_W:0] beat_room;
  wire                   dec_valid;
  wire [  `VD_KEY_W-1:0] dec_key;
  wire [`VD_IFLAG_W-1:0] dec_flag;

  vd_fetch_varint #(
      .SLOTS    (SLOTS),
      .REC_DEPTH(REC_DEPTH),
      .OUT_DEPTH(OUT_DEPTH)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (abort),
      .idle      (idle),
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

  // RESET
  // The first cycle is a reset, and checks start once one has been seen.
  reg reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire checking = reset_seen && rst_n;

  // STREAM SIDE
  // Records carry at least one byte and one item, and a record shares its first beat only with
  // an earlier record. Beats come whenever the window has room, since the properties do not
  // depend on which beat is where.
  reg  had_record;
  wire rec_push = rec_valid && rec_ready && !abort;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      had_record <= 1'b0;
    end else if (rec_push) begin
      had_record <= 1'b1;
    end
  end

  always @(*) begin
    if (!reset_seen) begin
      assume (!rst_n);
    end
    if (rec_valid) begin
      assume (rec_ready && !abort);
      assume ((rec_bytes != 0) && (rec_bytes <= 10 * `VD_MAX_BAG_LEN));
      assume ((rec_items != 0) && (rec_items <= `VD_MAX_BAG_LEN));
      assume (!rec_shared || had_record);
    end
    if (beat_valid) begin
      assume (!abort && (beat_room != 0));
    end
  end

  // SHADOW BOOK
  // The current bag's start and length, the items it still owes, and the items owed in all.
  reg  [`VD_BYTES_W-1:0] bag_bytes;
  reg  [      POS_W-1:0] bag_start;
  reg  [    `VD_LEN_W:0] bag_items_left;
  reg  [    COUNT_W-1:0] owed_items;  // items of pushed records not yet taken
  wire                   item_taken = dec_valid && dec_ready;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      bag_items_left <= {(`VD_LEN_W + 1) {1'b0}};
      owed_items     <= {COUNT_W{1'b0}};
    end else begin
      if (dut.next_take) begin
        bag_bytes      <= dut.next_bytes;
        bag_start      <= dut.next_start;
        bag_items_left <= {1'b0, dut.next_items};
      end else if (dut.tok_go) begin
        bag_items_left <= bag_items_left - 1'b1;
      end
      owed_items <= owed_items + (rec_push ? {{(COUNT_W - `VD_LEN_W) {1'b0}}, rec_items} :
          {COUNT_W{1'b0}}) - {{(COUNT_W - 1) {1'b0}}, item_taken};
    end
  end

  wire    [`VD_BYTES_W-1:0] consumed = bag_bytes - dut.left_reg;
  wire    [      POS_W-1:0] bag_last = bag_start + bag_bytes[POS_W-1:0] - 1'b1;
  reg     [            3:0] step_len;  // bytes of the varint taken
  integer                   index;

  always @(*) begin
    step_len = 4'd0;
    for (index = 0; index < `VD_MAX_VARINT; index = index + 1) begin
      if (dut.pick[index]) begin
        step_len = index[3:0] + 4'd1;
      end
    end
  end

  // PROPERTIES
  always @(*) begin
    if (checking && !abort) begin
      // exactly n items per record
      if (dut.tok_go) begin
        assert (bag_items_left != 0);
      end
      if (dut.bag_done) begin
        assert (bag_items_left == (dut.tok_go ? 1 : 0));
      end
      if (dec_valid) begin
        assert (owed_items != 0);
      end
      if (idle) begin
        assert (owed_items == 0);
      end

      // the pointer within its bag
      if (dut.varint_go) begin
        assert ((step_len != 0) && ({{(`VD_BYTES_W - 4) {1'b0}}, step_len} <= dut.left_reg));
        assert (dut.at_end == ({{(`VD_BYTES_W - 4) {1'b0}}, step_len} == dut.left_reg));
      end
      if (dut.skip_go && !dut.skip_all) begin
        assert ({{(`VD_BYTES_W - 6) {1'b0}}, dut.slot_rest} < dut.left_reg);
      end

      // every byte read is loaded, and a slot is dropped only once loaded
      if (dut.varint_go || dut.skip_go) begin
        assert ({1'b0, dut.ptr_rank} < dut.loaded_reg);
      end
      if (dut.varint_go && ({1'b0, dut.ptr_reg[4:0]} + {2'd0, step_len} > 6'd32)) begin
        assert ({1'b0, dut.ptr_rank} + 1'b1 < dut.loaded_reg);
      end
      if (dut.drop) begin
        assert (dut.loaded_reg != 0);
      end
    end
  end

  // INVARIANTS
  // These tie the unit's state to the shadow book, so that k-induction closes.
  localparam REC_COUNT_W = $clog2(REC_DEPTH + 1);
  localparam OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam REC_W = 5 + `VD_BYTES_W + `VD_LEN_W + 1;

  wire    [REC_COUNT_W-1:0] rec_count = dut.u_records.count_reg;
  wire    [OUT_COUNT_W-1:0] out_count = dut.u_items.count_reg;
  wire    [     SLOT_W-1:0] end_rank = dut.end_slot - dut.head_slot_reg;
  wire                      reading = dut.bag_reg && (dut.left_reg != 0);
  reg     [    COUNT_W-1:0] queued_items;
  reg     [      REC_W-1:0] head_record;
  integer                   place;

  always @(*) begin
    queued_items = {COUNT_W{1'b0}};
    head_record  = {REC_W{1'b0}};
    for (place = 0; place < REC_DEPTH; place = place + 1) begin
      if ((place[REC_COUNT_W-1:0] - dut.u_records.rd_ptr_reg) % REC_DEPTH < rec_count) begin
        queued_items = queued_items + {{(COUNT_W - `VD_LEN_W) {1'b0}},
            dut.u_records.g_slice[0].mem[place][`VD_LEN_W:1]};
      end
      if (place == dut.u_records.rd_ptr_reg) begin
        head_record = dut.u_records.g_slice[0].mem[place];
      end
    end
  end

  always @(*) begin
    if (checking) begin
      // queues and counts
      assert (rec_count <= REC_DEPTH);
      assert (dut.u_records.wr_ptr_reg == (dut.u_records.rd_ptr_reg + rec_count) % REC_DEPTH);
      assert (out_count <= OUT_DEPTH);
      assert (dut.u_items.wr_ptr_reg == (dut.u_items.rd_ptr_reg + out_count) % OUT_DEPTH);
      assert ({2'd0, dut.owed_reg} == {4'd0, dut.tok_valid_reg} + {4'd0, dut.delta_valid_reg} +
          {4'd0, dut.low_valid_reg} + {4'd0, dut.high_valid_reg} + {2'd0, out_count});
      assert (dut.owed_reg <= OUT_DEPTH);
      assert (owed_items == dut.owed_reg + (dut.bag_reg ? dut.items_reg : 0) + queued_items);
      assert (dut.loaded_reg <= ALL_SLOTS);

      // pointer copies
      assert (dut.ptr_cont_reg[0] == dut.ptr_reg);
      assert (dut.ptr_cont_reg[1] == dut.ptr_reg);
      assert (dut.ptr_check_reg == dut.ptr_reg);
      assert (dut.ptr_data_reg == dut.ptr_reg);

      // the current bag
      if (dut.bag_reg) begin
        assert (dut.retain_reg);
        assert (bag_items_left == {1'b0, dut.items_reg});
        assert ((bag_bytes != 0) && (dut.left_reg <= bag_bytes));
        assert (dut.ptr_reg == bag_start + consumed[POS_W-1:0]);
        assert (dut.end_reg == bag_last);
      end
      if (dut.bag_reg && !dut.decided_reg) begin
        assert ((dut.items_reg != 0) && (dut.left_reg != 0));
      end
      if (!dut.bag_reg) begin
        assert (bag_items_left == 0);
      end

      // the window
      if (reading) begin
        assert ({1'b0, dut.ptr_rank} <= dut.loaded_reg);
      end else if (dut.retain_reg) begin
        assert ({1'b0, end_rank} < dut.loaded_reg);
      end else begin
        assert ((dut.head_slot_reg == 0) && (dut.end_reg == {POS_W{1'b1}}));
      end

      // records in the queue
      assert (had_record == (dut.retain_reg || (rec_count != 0)));
      if (!dut.retain_reg && (rec_count != 0)) begin
        assert (!head_record[0]);
      end
      for (place = 0; place < REC_DEPTH; place = place + 1) begin
        if ((place[REC_COUNT_W-1:0] - dut.u_records.rd_ptr_reg) % REC_DEPTH < rec_count) begin
          assert (dut.u_records.g_slice[0].mem[place][`VD_LEN_W:1] != 0);
          assert (dut.u_records.g_slice[0].mem[place][`VD_LEN_W+`VD_BYTES_W:`VD_LEN_W+1] != 0);
        end
      end
    end
  end

endmodule
