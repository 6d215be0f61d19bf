// Formal harness of the sequencer against a shadow slot book.
`include "vd_defines.vh"

module vd_seq_formal #(
    parameter NUM_SLOTS = 4,
    parameter RETIRE_BOUND = 3,
    parameter MAX_ITEMS = `VD_MAX_BAG_LEN
) (
    input wire clk,
    input wire rst_n,
    input wire abort,

    input wire                   fq_valid,
    input wire                   fq_hdr,
    input wire                   fq_bank,
    input wire [  `VD_TBL_W-1:0] fq_table,
    input wire [ `VD_MODE_W-1:0] fq_mode,
    input wire [  `VD_FMT_W-1:0] fq_fmt,
    input wire [ `VD_FRAC_W-1:0] fq_frac,
    input wire [`VD_BEATS_W-1:0] fq_beats,
    input wire [`VD_ELEMS_W-1:0] fq_elems,
    input wire [`VD_CAUSE_W-1:0] fq_cause,
    input wire [  `VD_LEN_W-1:0] fq_count,
    input wire [ `VD_ADDR_W-1:0] fq_emb_addr,
    input wire [ `VD_ADDR_W-1:0] fq_stat_addr,
    input wire                   fq_job_last,
    input wire [  `VD_KEY_W-1:0] fq_key,
    input wire [  `VD_WGT_W-1:0] fq_weight,
    input wire                   fq_flag,
    input wire                   hq_ready,

    input wire                   hc_valid,
    input wire [ `VD_SLOT_W-1:0] hc_slot,
    input wire [  `VD_GEN_W-1:0] hc_gen,
    input wire [`VD_CAUSE_W-1:0] hc_cause,
    input wire                   hc_zero,

    input wire                   pc_valid,
    input wire [ `VD_SLOT_W-1:0] pc_slot,
    input wire [  `VD_GEN_W-1:0] pc_gen,
    input wire [`VD_CAUSE_W-1:0] pc_cause,

    input wire                  rt_ready,
    input wire                  rt_free_valid,
    input wire [`VD_SLOT_W-1:0] rt_free_slot
);

  localparam [`VD_SLOT_W-1:0] LAST_SLOT = NUM_SLOTS - 1;
  localparam [`VD_LEN_W-1:0] MAX_LEN = MAX_ITEMS;
  localparam [`VD_LEN_W-1:0] ONE = 1;
  localparam [`VD_LEN_W-1:0] TWO = 2;
  localparam WAIT_W = 4;

  // DESIGN
  wire                   idle;
  wire [  `VD_GEN_W-1:0] cur_gen;
  wire                   fq_ready;
  wire                   hq_valid;
  wire [ `VD_SLOT_W-1:0] hq_slot;
  wire [  `VD_GEN_W-1:0] hq_gen;
  wire                   hq_bank;
  wire [  `VD_TBL_W-1:0] hq_table;
  wire [ `VD_MODE_W-1:0] hq_mode;
  wire [  `VD_FMT_W-1:0] hq_fmt;
  wire [ `VD_FRAC_W-1:0] hq_frac;
  wire [  `VD_KEY_W-1:0] hq_key;
  wire [  `VD_WGT_W-1:0] hq_weight;
  wire                   hq_flag;
  wire                   oldest_valid;
  wire [ `VD_SLOT_W-1:0] oldest_slot;
  wire                   rt_valid;
  wire [ `VD_SLOT_W-1:0] rt_slot;
  wire                   rt_bank;
  wire [  `VD_TBL_W-1:0] rt_table;
  wire [ `VD_MODE_W-1:0] rt_mode;
  wire [  `VD_FMT_W-1:0] rt_fmt;
  wire [`VD_BEATS_W-1:0] rt_beats;
  wire [`VD_ELEMS_W-1:0] rt_elems;
  wire [`VD_CAUSE_W-1:0] rt_cause;
  wire [  `VD_LEN_W-1:0] rt_count;
  wire                   rt_zero_seen;
  wire [ `VD_ADDR_W-1:0] rt_emb_addr;
  wire [ `VD_ADDR_W-1:0] rt_stat_addr;
  wire                   rt_job_last;

  vd_seq #(
      .NUM_SLOTS(NUM_SLOTS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .idle         (idle),
      .cur_gen      (cur_gen),
      .fq_valid     (fq_valid),
      .fq_ready     (fq_ready),
      .fq_hdr       (fq_hdr),
      .fq_bank      (fq_bank),
      .fq_table     (fq_table),
      .fq_mode      (fq_mode),
      .fq_fmt       (fq_fmt),
      .fq_frac      (fq_frac),
      .fq_beats     (fq_beats),
      .fq_elems     (fq_elems),
      .fq_cause     (fq_cause),
      .fq_count     (fq_count),
      .fq_emb_addr  (fq_emb_addr),
      .fq_stat_addr (fq_stat_addr),
      .fq_job_last  (fq_job_last),
      .fq_key       (fq_key),
      .fq_weight    (fq_weight),
      .fq_flag      (fq_flag),
      .hq_valid     (hq_valid),
      .hq_ready     (hq_ready),
      .hq_slot      (hq_slot),
      .hq_gen       (hq_gen),
      .hq_bank      (hq_bank),
      .hq_table     (hq_table),
      .hq_mode      (hq_mode),
      .hq_fmt       (hq_fmt),
      .hq_frac      (hq_frac),
      .hq_key       (hq_key),
      .hq_weight    (hq_weight),
      .hq_flag      (hq_flag),
      .hc_valid     (hc_valid),
      .hc_slot      (hc_slot),
      .hc_gen       (hc_gen),
      .hc_cause     (hc_cause),
      .hc_zero      (hc_zero),
      .pc_valid     (pc_valid),
      .pc_slot      (pc_slot),
      .pc_gen       (pc_gen),
      .pc_cause     (pc_cause),
      .oldest_valid (oldest_valid),
      .oldest_slot  (oldest_slot),
      .rt_valid     (rt_valid),
      .rt_ready     (rt_ready),
      .rt_slot      (rt_slot),
      .rt_bank      (rt_bank),
      .rt_table     (rt_table),
      .rt_mode      (rt_mode),
      .rt_fmt       (rt_fmt),
      .rt_beats     (rt_beats),
      .rt_elems     (rt_elems),
      .rt_cause     (rt_cause),
      .rt_count     (rt_count),
      .rt_zero_seen (rt_zero_seen),
      .rt_emb_addr  (rt_emb_addr),
      .rt_stat_addr (rt_stat_addr),
      .rt_job_last  (rt_job_last),
      .rt_free_valid(rt_free_valid),
      .rt_free_slot (rt_free_slot)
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

  // SHADOW SLOT BOOK
  reg [`VD_GEN_W-1:0] gen;
  reg [`VD_SLOT_W-1:0] next_alloc;
  reg [`VD_SLOT_W-1:0] next_retire;
  reg [`VD_SLOT_W-1:0] next_free;
  reg [`VD_SLOT_W-1:0] cur_slot;
  reg [`VD_LEN_W-1:0] items_left;
  reg [NUM_SLOTS-1:0] allocated;  // header in, slot not yet freed
  reg [NUM_SLOTS-1:0] retired;  // handed over on rt_*, not yet freed
  reg [`VD_LEN_W-1:0] expected[NUM_SLOTS];
  reg [`VD_LEN_W-1:0] issued[NUM_SLOTS];  // items stamped with the slot
  reg [`VD_LEN_W-1:0] received[NUM_SLOTS];  // contributions of the current generation
  reg [`VD_CAUSE_W-1:0] cause[NUM_SLOTS];
  reg [NUM_SLOTS-1:0] zero_seen;
  reg [NUM_SLOTS-1:0] bank;
  reg [NUM_SLOTS-1:0] job_last;
  reg [`VD_TBL_W-1:0] table_number[NUM_SLOTS];
  reg [`VD_MODE_W-1:0] mode[NUM_SLOTS];
  reg [`VD_BEATS_W-1:0] beats[NUM_SLOTS];
  reg [`VD_FMT_W-1:0] fmt[NUM_SLOTS];
  reg [`VD_ELEMS_W-1:0] elems[NUM_SLOTS];
  reg [`VD_ADDR_W-1:0] emb_addr[NUM_SLOTS];
  reg [`VD_ADDR_W-1:0] stat_addr[NUM_SLOTS];

  wire fq_taken = fq_valid && fq_ready;
  wire hdr_taken = fq_taken && fq_hdr;
  wire hq_taken = hq_valid && hq_ready;
  wire rt_taken = rt_valid && rt_ready;
  wire hc_current = hc_valid && (hc_gen == gen);
  wire pc_current = pc_valid && (pc_gen == gen);
  wire hc_counted = hc_current && !abort;
  wire pc_counted = pc_current && !abort;
  wire same_slot = hc_current && pc_current && (hc_slot == pc_slot);

  function [`VD_SLOT_W-1:0] advance;
    input [`VD_SLOT_W-1:0] slot;
    begin
      advance = (slot == LAST_SLOT) ? {`VD_SLOT_W{1'b0}} : slot + 1'b1;
    end
  endfunction

  integer s;

  always @(posedge clk) begin
    if (!rst_n) begin
      gen <= {`VD_GEN_W{1'b0}};
    end else if (abort) begin
      gen <= gen + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      next_alloc  <= {`VD_SLOT_W{1'b0}};
      next_retire <= {`VD_SLOT_W{1'b0}};
      next_free   <= {`VD_SLOT_W{1'b0}};
      cur_slot    <= {`VD_SLOT_W{1'b0}};
      items_left  <= {`VD_LEN_W{1'b0}};
      allocated   <= {NUM_SLOTS{1'b0}};
      retired     <= {NUM_SLOTS{1'b0}};
    end else begin
      if (hdr_taken) begin
        next_alloc            <= advance(next_alloc);
        cur_slot              <= next_alloc;
        items_left            <= fq_count;
        allocated[next_alloc] <= 1'b1;
      end else if (fq_taken) begin
        items_left <= items_left - ONE;
      end
      if (rt_taken) begin
        next_retire          <= advance(next_retire);
        retired[next_retire] <= 1'b1;
      end
      if (rt_free_valid) begin
        next_free            <= advance(next_free);
        allocated[next_free] <= 1'b0;
        retired[next_free]   <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin
      if (hdr_taken && (next_alloc == s)) begin
        expected[s]     <= fq_count;
        issued[s]       <= {`VD_LEN_W{1'b0}};
        received[s]     <= {`VD_LEN_W{1'b0}};
        cause[s]        <= fq_cause;
        zero_seen[s]    <= 1'b0;
        bank[s]         <= fq_bank;
        job_last[s]     <= fq_job_last;
        table_number[s] <= fq_table;
        mode[s]         <= fq_mode;
        beats[s]        <= fq_beats;
        fmt[s]          <= fq_fmt;
        elems[s]        <= fq_elems;
        emb_addr[s]     <= fq_emb_addr;
        stat_addr[s]    <= fq_stat_addr;
      end else begin
        if (hq_taken && (cur_slot == s)) begin
          issued[s] <= issued[s] + ONE;
        end
        received[s] <= received[s] + ((hc_counted && (hc_slot == s)) ? ONE : 0) +
            ((pc_counted && (pc_slot == s)) ? ONE : 0);
        if (hc_counted && (hc_slot == s)) begin
          zero_seen[s] <= zero_seen[s] | hc_zero;
        end
        cause[s] <= cause[s] | ((hc_counted && (hc_slot == s)) ? hc_cause : 0) |
            ((pc_counted && (pc_slot == s)) ? pc_cause : 0);
      end
    end
  end

  // FETCHER SIDE
  // A bag is one header and exactly its count of items, held until taken.
  reg fq_wait;
  reg fq_hdr_held;
  reg [`VD_LEN_W-1:0] fq_count_held;

  always @(posedge clk) begin
    fq_wait       <= rst_n && fq_valid && !fq_ready && !abort;
    fq_hdr_held   <= fq_hdr;
    fq_count_held <= fq_count;
  end

  always @(*) begin
    if (!reset_seen) begin
      assume (!rst_n);
    end
    if (fq_valid && fq_hdr) begin
      assume (items_left == {`VD_LEN_W{1'b0}});
      assume (fq_count <= MAX_LEN);
    end
    if (fq_valid && !fq_hdr) begin
      assume (items_left != {`VD_LEN_W{1'b0}});
    end
    if (fq_wait && !abort) begin
      assume (fq_valid && (fq_hdr == fq_hdr_held));
      if (fq_hdr) begin
        assume (fq_count == fq_count_held);
      end
    end
  end

  // POOL AND HASH SIDE
  // Contributions of the current generation come only for stamped items still owed. Those of
  // an older generation may name any slot at any time.
  function [`VD_LEN_W-1:0] owed;
    input [`VD_SLOT_W-1:0] slot;
    begin
      owed = issued[slot] - received[slot];
    end
  endfunction

  always @(*) begin
    if (hc_valid) begin
      assume (hc_slot <= LAST_SLOT);
    end
    if (pc_valid) begin
      assume (pc_slot <= LAST_SLOT);
    end
    if (hc_current) begin
      assume (allocated[hc_slot] && (owed(hc_slot) >= (same_slot ? TWO : ONE)));
    end
    if (pc_current) begin
      assume (allocated[pc_slot] && (owed(pc_slot) >= (same_slot ? TWO : ONE)));
    end
    if (rt_free_valid && !abort) begin
      assume (retired[next_free] && (rt_free_slot == next_free));
    end
  end

  // PROPERTIES
  wire head_complete = allocated[next_retire] && !retired[next_retire] &&
      (received[next_retire] == expected[next_retire]);
  wire head_offered = rt_valid && (rt_slot == next_retire);
  reg [WAIT_W-1:0] retire_wait;

  always @(posedge clk) begin
    if (!rst_n || abort || !head_complete || head_offered) begin
      retire_wait <= {WAIT_W{1'b0}};
    end else begin
      retire_wait <= retire_wait + 1'b1;
    end
  end

  always @(*) begin
    if (checking) begin
      // generation and ring order
      assert (cur_gen == gen);
      if (hq_valid) begin
        assert ((hq_slot == cur_slot) && (hq_gen == gen) && allocated[cur_slot]);
        assert ((hq_fmt == fq_fmt) && (hq_frac == fq_frac));
      end

      // exclusive ownership
      if (hdr_taken) begin
        assert (!allocated[next_alloc]);
      end

      // retirement order and completeness
      if (rt_valid) begin
        assert (rt_slot == next_retire);
        assert (allocated[rt_slot] && !retired[rt_slot]);
        assert (received[rt_slot] == expected[rt_slot]);
        assert (rt_count == expected[rt_slot]);
      end

      // header and collected fields
      if (rt_valid) begin
        assert (rt_bank == bank[rt_slot]);
        assert (rt_table == table_number[rt_slot]);
        assert (rt_mode == mode[rt_slot]);
        assert (rt_beats == beats[rt_slot]);
        assert (rt_fmt == fmt[rt_slot]);
        assert (rt_elems == elems[rt_slot]);
        assert (rt_emb_addr == emb_addr[rt_slot]);
        assert (rt_stat_addr == stat_addr[rt_slot]);
        assert (rt_job_last == job_last[rt_slot]);
        assert (rt_cause == cause[rt_slot]);
        assert (rt_zero_seen == zero_seen[rt_slot]);
      end

      // oldest bag
      if (oldest_valid) begin
        assert (allocated[oldest_slot] && !retired[oldest_slot]);
      end

      assert (retire_wait <= RETIRE_BOUND);
    end
  end

  // INVARIANTS
  // These tie the unit's state to the shadow book, so that k-induction closes. Slots from the
  // oldest held one onwards are, in ring order, retired, launched (fetch stage, then
  // retirement FIFO) and not yet launched.
  localparam HDR_W = 1 + `VD_TBL_W + `VD_MODE_W + `VD_FMT_W + `VD_BEATS_W + `VD_ELEMS_W +
      `VD_LEN_W + 2 * `VD_ADDR_W + 1;
  localparam RT_W = `VD_SLOT_W + HDR_W + `VD_CAUSE_W + 1;
  localparam RING_W = $clog2(NUM_SLOTS);
  localparam COUNT_W = RING_W + 3;  // sums of counts never wrap

  function [RING_W-1:0] ring;
    input [`VD_SLOT_W-1:0] slot;
    begin
      ring = slot[RING_W-1:0];
    end
  endfunction

  function [HDR_W-1:0] header;
    input integer slot;
    begin
      header = {
        bank[slot],
        table_number[slot],
        mode[slot],
        fmt[slot],
        beats[slot],
        elems[slot],
        expected[slot],
        emb_addr[slot],
        stat_addr[slot],
        job_last[slot]
      };
    end
  endfunction

  function [RT_W-1:0] retire_word;
    input integer slot;
    begin
      retire_word = {slot[`VD_SLOT_W-1:0], header(slot), cause[slot], zero_seen[slot]};
    end
  endfunction

  function [COUNT_W-1:0] ones;
    input [NUM_SLOTS-1:0] bits;
    integer i;
    begin
      ones = {COUNT_W{1'b0}};
      for (i = 0; i < NUM_SLOTS; i = i + 1) begin
        ones = ones + {{(COUNT_W - 1) {1'b0}}, bits[i]};
      end
    end
  endfunction

  wire [COUNT_W-1:0] held_count = ones(allocated);
  wire [COUNT_W-1:0] retired_count = ones(retired);
  wire [COUNT_W-1:0] fifo_count = dut.rt_count_used;
  wire [COUNT_W-1:0] fetch_count = {{(COUNT_W - 1) {1'b0}}, dut.fetch_valid_reg};
  wire [COUNT_W-1:0] unlaunched_count = dut.unlaunched_reg[COUNT_W-1:0];
  wire [RING_W-1:0] launch_ring = ring(dut.launch_ptr_reg);
  wire [RING_W-1:0] retire_ring = ring(next_retire);
  wire [RING_W-1:0] free_ring = ring(next_free);
  wire [RING_W-1:0] fifo_read = dut.u_rt_fifo.rd_ptr_reg;
  wire [RING_W-1:0] fifo_write = dut.u_rt_fifo.wr_ptr_reg;
  wire [RING_W-1:0] fetch_ring = ring(dut.fetch_slot_reg);
  wire head_launched = (fifo_count != 0) || dut.fetch_valid_reg;

  integer slot;
  integer place;
  reg [RING_W-1:0] offset;
  reg [RING_W-1:0] position;
  reg [`VD_LEN_W-1:0] pending;
  reg [`VD_CAUSE_W-1:0] pending_cause;
  reg pending_zero;

  always @(*) begin
    if (checking) begin
      // pointers and counts
      assert ((next_alloc <= LAST_SLOT) && (next_retire <= LAST_SLOT) && (next_free <= LAST_SLOT));
      assert (dut.launch_ptr_reg <= LAST_SLOT);
      assert (dut.alloc_ptr_reg == next_alloc);
      assert (dut.busy_reg == allocated);
      assert (dut.unlaunched_reg <= NUM_SLOTS);
      assert (retired_count + fifo_count + fetch_count + unlaunched_count == held_count);
      assert (retire_ring == free_ring + retired_count[RING_W-1:0]);
      assert (launch_ring == retire_ring + fifo_count[RING_W-1:0] + fetch_count[RING_W-1:0]);
      assert (ring(next_alloc) == launch_ring + unlaunched_count[RING_W-1:0]);
      assert (fifo_write == fifo_read + fifo_count[RING_W-1:0]);
      if (dut.fetch_valid_reg) begin
        assert (dut.fetch_slot_reg <= LAST_SLOT);
        assert (fetch_ring == retire_ring + fifo_count[RING_W-1:0]);
      end

      // current bag
      if (items_left != 0) begin
        assert ((dut.cur_slot_reg == cur_slot) && (cur_slot <= LAST_SLOT));
        assert (ring(cur_slot) + 1'b1 == ring(next_alloc));
        assert (allocated[cur_slot] && (unlaunched_count != 0));
      end

      // pending contributions
      if (dut.hc_hit_reg) begin
        assert ((dut.hc_slot_reg <= LAST_SLOT) && allocated[dut.hc_slot_reg]);
      end

      // every held slot
      for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
        offset = slot[RING_W-1:0] - free_ring;
        pending = ((dut.hc_hit_reg && (dut.hc_slot_reg == slot)) ? ONE : 0) +
            ((dut.pc_hit_reg && (dut.pc_slot_reg == slot)) ? ONE : 0);
        pending_cause = ((dut.hc_hit_reg && (dut.hc_slot_reg == slot)) ? dut.hc_cause_reg : 0) |
            ((dut.pc_hit_reg && (dut.pc_slot_reg == slot)) ? dut.pc_cause_reg : 0);
        pending_zero = dut.hc_hit_reg && (dut.hc_slot_reg == slot) && dut.hc_zero_reg;
        assert (allocated[slot] == ({1'b0, offset} < held_count));
        assert (retired[slot] == ({1'b0, offset} < retired_count));
        if (allocated[slot]) begin
          assert (expected[slot] <= MAX_LEN);
          assert ((received[slot] <= issued[slot]) && (issued[slot] <= expected[slot]));
          if ((items_left != 0) && (cur_slot == slot)) begin
            assert (issued[slot] + items_left == expected[slot]);
          end
          assert (dut.remaining_reg[slot] == expected[slot] - received[slot] + pending);
          assert (cause[slot] == (dut.cause_reg[slot] | pending_cause));
          assert (zero_seen[slot] == (dut.zero_reg[slot] | pending_zero));
          if ({1'b0, offset} >= retired_count + fifo_count + fetch_count) begin
            assert (dut.u_hdr_ram.g_array.mem[slot] == header(slot));
          end else begin
            assert (received[slot] == expected[slot]);
          end
        end
      end

      // fetch stage and retirement FIFO
      // Written per slot and per FIFO place, so that no check picks a slot by a variable index.
      for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
        offset   = slot[RING_W-1:0] - retire_ring;
        position = fifo_read + offset;
        if (dut.fetch_valid_reg && (fetch_ring == slot)) begin
          assert (dut.hdr_rd_data == header(slot));
          assert (dut.fetch_cause_reg == cause[slot]);
          assert (dut.fetch_zero_reg == zero_seen[slot]);
        end
        for (place = 0; place < 4; place = place + 1) begin
          if (({1'b0, offset} < fifo_count) && (position == place)) begin
            assert (dut.u_rt_fifo.g_slice[0].mem[place] == retire_word(slot));
          end
        end
      end

      // oldest bag wait
      if (retire_wait != 0) begin
        assert (dut.remaining_reg[next_retire] == 0);
      end
      if (retire_wait >= 2) begin
        assert (head_launched);
      end
      if (retire_wait >= 3) begin
        assert (fifo_count != 0);
      end
    end
  end

endmodule
