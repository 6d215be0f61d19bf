// Assertions for the delta-varint decoder: item counts, pointer bound and handshakes.
`include "vd_defines.vh"

module vd_fetch_varint_sva #(
    parameter SLOTS       = 4,
    parameter OUT_DEPTH   = 8,
    parameter CONT_COPIES = 2
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           abort,
    input wire                           idle,
    input wire                           rec_valid,
    input wire                           rec_ready,
    input wire [        `VD_BYTES_W-1:0] rec_bytes,
    input wire [          `VD_LEN_W-1:0] rec_items,
    input wire                           next_take,
    input wire [          `VD_LEN_W-1:0] next_items,
    input wire                           next_shared,
    input wire                           beat_valid,
    input wire [        $clog2(SLOTS):0] loaded_reg,
    input wire [      $clog2(SLOTS)-1:0] head_slot_reg,
    input wire [      $clog2(SLOTS)-1:0] fill_slot,
    input wire [      $clog2(SLOTS)-1:0] end_slot,
    input wire                           retain_reg,
    input wire                           drop,
    input wire                           bag_reg,
    input wire                           decided_reg,
    input wire [      $clog2(SLOTS)+4:0] ptr_reg,
    input wire [      $clog2(SLOTS)+4:0] ptr_cont_reg  [CONT_COPIES],
    input wire [      $clog2(SLOTS)+4:0] ptr_check_reg,
    input wire [      $clog2(SLOTS)+4:0] ptr_data_reg,
    input wire [      $clog2(SLOTS)-1:0] ptr_slot,
    input wire [        `VD_BYTES_W-1:0] left_reg,
    input wire [          `VD_LEN_W-1:0] items_reg,
    input wire                           first_reg,
    input wire [        `VD_IFLAG_W-1:0] kind_reg,
    input wire                           varint_go,
    input wire                           fill_go,
    input wire                           skip_go,
    input wire                           skip_all,
    input wire [                    5:0] slot_rest,
    input wire                           bag_done,
    input wire [     `VD_MAX_VARINT-1:0] pick,
    input wire                           at_end,
    input wire                           broken,
    input wire                           stop_err,
    input wire                           stop_cont,
    input wire                           tenth_bad,
    input wire                           after_err,
    input wire                           last_item,
    input wire [              SLOTS-1:0] slot_err_reg,
    input wire                           tok_go,
    input wire [$clog2(OUT_DEPTH+1)-1:0] owed_reg,
    input wire                           high_valid_reg,
    input wire                           out_in_ready,
    input wire                           dec_valid,
    input wire                           dec_ready,
    input wire [          `VD_KEY_W-1:0] dec_key,
    input wire [        `VD_IFLAG_W-1:0] dec_flag
);

  // rst_n at the last edge, low until the first reset. A disable condition reads rst_n after the
  // edge, so a reset of one edge needs this to cover the checks that span it, and a unit's reset
  // copy is unknown until the pin reaches it.
  logic reset_seen;
  logic rst_q;
  initial begin
    reset_seen = 1'b0;
    rst_q = 1'b0;
  end
  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
    rst_q <= rst_n === 1'b1 && reset_seen;
  end

  localparam SLOT_W = $clog2(SLOTS);
  localparam [`VD_IFLAG_W-1:0] FLAG_FETCH = 1 << `VD_IFLAG_FETCH;
  localparam [`VD_IFLAG_W-1:0] FLAG_BAD = 1 << `VD_IFLAG_BAD_IDS;

  wire dec_done = dec_valid && dec_ready;
  wire [SLOT_W-1:0] ptr_rank = ptr_slot - head_slot_reg;

  // Length of the varint the loop takes, from its pick.
  logic [4:0] step_len;
  always @(*) begin
    step_len = 5'd0;
    for (int i = 0; i < `VD_MAX_VARINT; i++) begin
      if (pick[i]) step_len = 5'(i + 1);
    end
  end

  // RECORDS AND BEATS
  record_room :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) rec_valid && !abort |-> rec_ready);

  record_has_bytes :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      rec_valid |-> rec_bytes != '0 && rec_items != '0);

  beat_room :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) beat_valid |-> loaded_reg < SLOTS);

  drop_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) drop |-> loaded_reg != '0);

  // The pointer lies in a loaded slot or just past the last one.
  pointer_in_window :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      bag_reg && left_reg != '0 |-> {1'b0, ptr_rank} <= loaded_reg);

  // A bag's last slot stays loaded until the next bag starts.
  end_slot_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q || abort)
      retain_reg && !(bag_reg && left_reg != '0) |->
      {1'b0, end_slot - head_slot_reg} < loaded_reg);

  // POINTER LOOP
  logic copies_equal;

  always_comb begin
    copies_equal = ptr_check_reg == ptr_reg && ptr_data_reg == ptr_reg;
    foreach (ptr_cont_reg[copy]) if (ptr_cont_reg[copy] != ptr_reg) copies_equal = 1'b0;
  end

  pointer_copies :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) copies_equal);

  // The pointer never passes the bag's last byte, and every byte it reads is loaded.
  varint_in_bag :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      varint_go |-> step_len != 5'd0 && $onehot(
      pick
  ) && {9'd0, step_len} <= left_reg);

  varint_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      varint_go |-> {1'b0, ptr_rank} < loaded_reg && ({1'b0, ptr_reg[4:0]} + 6'(step_len) <= 6'd32 ||
      {1'b0, ptr_rank} + 1'b1 < loaded_reg));

  varint_end_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      varint_go |-> at_end == ({9'd0, step_len} == left_reg));

  skip_in_bag :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      skip_go |-> {1'b0, ptr_rank} < loaded_reg && (skip_all || {8'd0, slot_rest} < left_reg));

  good_steps_only_with_work :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      bag_reg && !decided_reg |-> items_reg != '0 && left_reg != '0);

  fill_has_items :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) fill_go |-> items_reg != '0);

  // A bag ends only once its items are issued and its bytes consumed.
  bag_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      bag_done |-> (varint_go && last_item && at_end) ||
      ((items_reg == '0 || (fill_go && last_item)) &&
       (left_reg == '0 || (skip_go && skip_all))));

  credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      owed_reg <= OUT_DEPTH && (!tok_go || owed_reg < OUT_DEPTH));

  item_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) high_valid_reg |-> out_in_ready);

  // ITEM COUNT
  // Each record owes exactly its n items, in record order. Once an item of a bag is flagged,
  // every later item of the bag carries the same flag.
  int unsigned owed_items[$];
  int unsigned owed_count;
  int unsigned taken_in_bag;
  logic [`VD_IFLAG_W-1:0] bag_flag;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      owed_items.delete();
      owed_count   <= 0;
      taken_in_bag <= 0;
      bag_flag     <= '0;
    end else begin
      if (dec_done && owed_items.size() != 0) begin
        if (taken_in_bag + 1 == owed_items[0]) begin
          void'(owed_items.pop_front());
          taken_in_bag <= 0;
          bag_flag     <= '0;
        end else begin
          taken_in_bag <= taken_in_bag + 1;
          bag_flag     <= (bag_flag != '0) ? bag_flag : dec_flag;
        end
      end
      if (rec_valid && rec_ready) owed_items.push_back(int'(rec_items));
      owed_count <= owed_count + ((rec_valid && rec_ready) ? int'(rec_items) : 0) -
          (dec_done ? 1 : 0);
    end
  end

  item_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q || abort)
      dec_valid |-> owed_count != 0);

  items_all_out :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) idle |-> owed_count == 0);

  // The loop's own count: a bag issues its n items between its start and its end.
  logic [`VD_LEN_W:0] issued_left;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      issued_left <= '0;
    end else if (next_take) begin
      issued_left <= {1'b0, next_items};
    end else if (tok_go) begin
      issued_left <= issued_left - 1'b1;
    end
  end

  issue_count :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q || abort)
      (!tok_go || issued_left != '0) && (!bag_done || issued_left == (tok_go ? 1 : 0)) &&
      (!bag_reg || issued_left == {1'b0, items_reg}));

  // FLAGS
  flag_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) dec_valid |-> dec_flag != 2'b11);

  flag_sticks :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q || abort)
      dec_valid && bag_flag != '0 |-> dec_flag == bag_flag);

  // ABORT
  logic quiet;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      quiet <= 1'b1;
    end else if (rec_valid) begin
      quiet <= 1'b0;
    end
  end

  nothing_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      quiet && !rec_valid |-> !dec_valid && !bag_reg && !tok_go && owed_reg == '0);

  // HANDSHAKE
  dec_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      dec_valid && !dec_ready && !abort |=> dec_valid && $stable(
      {dec_key, dec_flag}
  ));

  no_unknown :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) !$isunknown(
      {dec_valid, rec_ready, idle, loaded_reg, bag_reg}
  ));

  flag_known :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) dec_valid |-> !$isunknown(
      dec_flag
  ));

  // COVER POINTS
  c_len1 :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) varint_go && !broken && pick[0]);

  c_len2 :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) varint_go && !broken && pick[1]);

  c_len3 :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) varint_go && !broken && pick[2]);

  c_len4 :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) varint_go && !broken && pick[3]);

  c_len5 :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) varint_go && !broken && pick[4]);

  c_len6 :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) varint_go && !broken && pick[5]);

  c_len7 :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) varint_go && !broken && pick[6]);

  c_len8 :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) varint_go && !broken && pick[7]);

  c_len9 :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) varint_go && !broken && pick[8]);

  c_len10 :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) varint_go && !broken && pick[9]);

  c_bad_tenth :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
      varint_go && tenth_bad && !stop_err);

  c_bad_long :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
      varint_go && pick[`VD_MAX_VARINT-1] && stop_cont && !stop_err && !at_end);

  c_bad_cut :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
      varint_go && at_end && stop_cont && !stop_err);

  c_bad_missing :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
      varint_go && at_end && !last_item && !broken);

  c_bad_leftover :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
      varint_go && last_item && !at_end && !broken && !after_err);

  c_fetch_first :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) varint_go && stop_err && first_reg);

  c_fetch_later :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) varint_go && stop_err && !first_reg);

  c_fetch_leftover :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
      varint_go && last_item && !at_end && !broken && after_err);

  c_fetch_fill :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) fill_go && kind_reg == FLAG_FETCH);

  c_bad_fill :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) fill_go && kind_reg == FLAG_BAD);

  // An error byte after a BAD_IDS break is skipped unexamined.
  c_fetch_after_break :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
      skip_go && kind_reg == FLAG_BAD && slot_err_reg[ptr_slot]);

  c_fill_with_skip :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) fill_go && skip_go && !skip_all);

  c_start_shared :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) next_take && next_shared);

  c_start_new :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
      next_take && !next_shared && retain_reg);

  c_start_without_gap :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) bag_done && next_take && varint_go);

  // A varint that reaches into the beat loaded in the cycle before.
  logic              beat_last;
  logic [SLOT_W-1:0] fill_last;

  always @(posedge clk) begin
    beat_last <= beat_valid;
    fill_last <= fill_slot;
  end

  c_refill_edge :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
      varint_go && ({1'b0, ptr_reg[4:0]} + 6'(step_len) > 6'd32) && beat_last &&
      fill_last == ptr_slot + 1'b1);

  c_window_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) loaded_reg == SLOTS);

endmodule

bind vd_fetch_varint vd_fetch_varint_sva #(
    .SLOTS      (SLOTS),
    .OUT_DEPTH  (OUT_DEPTH),
    .CONT_COPIES(CONT_COPIES)
) u_sva (.*);
