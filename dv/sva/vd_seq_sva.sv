// Checker for the sequencer's slot ring, bag framing and retirement order.
`include "vd_defines.vh"

module vd_seq_sva #(
    parameter NUM_SLOTS = 64,
    parameter SLOT_AW = 6,
    parameter RT_COUNT_W = 2
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 abort,
    input wire                 idle,
    input wire [`VD_GEN_W-1:0] cur_gen,

    input wire                   fq_valid,
    input wire                   fq_ready,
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

    input wire                   hq_valid,
    input wire                   hq_ready,
    input wire [ `VD_SLOT_W-1:0] hq_slot,
    input wire [  `VD_GEN_W-1:0] hq_gen,
    input wire                   hq_bank,
    input wire [  `VD_TBL_W-1:0] hq_table,
    input wire [ `VD_MODE_W-1:0] hq_mode,
    input wire [  `VD_FMT_W-1:0] hq_fmt,
    input wire [ `VD_FRAC_W-1:0] hq_frac,
    input wire [  `VD_KEY_W-1:0] hq_key,
    input wire [  `VD_WGT_W-1:0] hq_weight,
    input wire [`VD_IFLAG_W-1:0] hq_flag,

    input wire                   hc_valid,
    input wire [ `VD_SLOT_W-1:0] hc_slot,
    input wire [  `VD_GEN_W-1:0] hc_gen,
    input wire [`VD_CAUSE_W-1:0] hc_cause,
    input wire                   hc_zero,
    input wire                   pc_valid,
    input wire [ `VD_SLOT_W-1:0] pc_slot,
    input wire [  `VD_GEN_W-1:0] pc_gen,
    input wire [`VD_CAUSE_W-1:0] pc_cause,

    input wire                  oldest_valid,
    input wire [`VD_SLOT_W-1:0] oldest_slot,

    input wire                   rt_valid,
    input wire                   rt_ready,
    input wire [ `VD_SLOT_W-1:0] rt_slot,
    input wire                   rt_bank,
    input wire [  `VD_TBL_W-1:0] rt_table,
    input wire [ `VD_MODE_W-1:0] rt_mode,
    input wire [  `VD_FMT_W-1:0] rt_fmt,
    input wire [`VD_BEATS_W-1:0] rt_beats,
    input wire [`VD_ELEMS_W-1:0] rt_elems,
    input wire [`VD_CAUSE_W-1:0] rt_cause,
    input wire [  `VD_LEN_W-1:0] rt_count,
    input wire                   rt_zero_seen,
    input wire [ `VD_ADDR_W-1:0] rt_emb_addr,
    input wire [ `VD_ADDR_W-1:0] rt_stat_addr,
    input wire                   rt_job_last,
    input wire                   rt_free_valid,
    input wire [ `VD_SLOT_W-1:0] rt_free_slot,

    input wire                  hdr_accept,
    input wire                  launch,
    input wire [   SLOT_AW-1:0] alloc_index,
    input wire [   SLOT_AW-1:0] launch_index,
    input wire                  fetch_valid_reg,
    input wire                  rt_in_ready,
    input wire [RT_COUNT_W-1:0] rt_count_used,

    input wire [`VD_SLOT_W-1:0] alloc_ptr_reg,
    input wire [`VD_SLOT_W-1:0] launch_ptr_reg,
    input wire [`VD_SLOT_W:0] unlaunched_reg,
    input wire [NUM_SLOTS-1:0] busy_reg,
    input wire [`VD_SLOT_W-1:0] fetch_slot_reg,
    input wire hc_hit_reg,
    input wire [`VD_SLOT_W-1:0] hc_slot_reg,
    input wire pc_hit_reg,
    input wire [`VD_SLOT_W-1:0] pc_slot_reg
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

  localparam SHADOW_SLOTS = 1 << `VD_SLOT_W;
  localparam logic [`VD_SLOT_W-1:0] LAST_SLOT = `VD_SLOT_W'(unsigned'(NUM_SLOTS - 1));
  localparam logic [`VD_LEN_W-1:0] ONE = 1;
  localparam logic [`VD_LEN_W-1:0] TWO = 2;
  localparam RETIRE_BOUND = 3;
  localparam HDR_W = 1 + `VD_TBL_W + `VD_MODE_W + `VD_FMT_W + `VD_BEATS_W + `VD_ELEMS_W +
      `VD_LEN_W + 2 * `VD_ADDR_W + 1;
  localparam PAYLOAD_HQ_W = `VD_SLOT_W + `VD_GEN_W + 1 + `VD_TBL_W + `VD_MODE_W + `VD_FMT_W +
      `VD_FRAC_W + `VD_KEY_W + `VD_WGT_W + `VD_IFLAG_W;
  localparam PAYLOAD_RT_W = `VD_SLOT_W + 1 + `VD_TBL_W + `VD_MODE_W + `VD_FMT_W + `VD_BEATS_W +
      `VD_ELEMS_W + `VD_CAUSE_W + `VD_LEN_W + 1 + 2 * `VD_ADDR_W + 1;

  // SHADOW STATE
  // The checker keeps its own slot book from the ports, independent of the design's pointers.
  logic [`VD_SLOT_W-1:0] next_alloc;
  logic [`VD_SLOT_W-1:0] next_retire;
  logic [`VD_SLOT_W-1:0] next_free;
  // indexed by the full slot width, so a slot number past NUM_SLOTS still has an entry
  logic [SHADOW_SLOTS-1:0] allocated;  // header in, slot not yet freed
  logic [SHADOW_SLOTS-1:0] retired;  // handed over on rt_*, not yet freed
  logic [`VD_LEN_W-1:0] expected[SHADOW_SLOTS];
  logic [`VD_LEN_W-1:0] received[SHADOW_SLOTS];
  logic [`VD_LEN_W-1:0] items_left;
  logic [`VD_SLOT_W-1:0] cur_slot;
  logic [`VD_FMT_W-1:0] cur_fmt;
  logic [`VD_FRAC_W-1:0] cur_frac;
  logic [HDR_W-1:0] header[SHADOW_SLOTS];
  logic [`VD_CAUSE_W-1:0] cause[SHADOW_SLOTS];
  logic [SHADOW_SLOTS-1:0] zero_seen;
  logic [3:0] retire_wait;

  wire hc_counted = hc_valid && hc_gen == cur_gen && !abort;
  wire pc_counted = pc_valid && pc_gen == cur_gen && !abort;
  wire rt_taken = rt_valid && rt_ready;
  wire fq_taken = fq_valid && fq_ready;

  wire [HDR_W-1:0] fq_header = {
    fq_bank,
    fq_table,
    fq_mode,
    fq_fmt,
    fq_beats,
    fq_elems,
    fq_count,
    fq_emb_addr,
    fq_stat_addr,
    fq_job_last
  };
  wire [HDR_W-1:0] rt_header = {
    rt_bank,
    rt_table,
    rt_mode,
    rt_fmt,
    rt_beats,
    rt_elems,
    rt_count,
    rt_emb_addr,
    rt_stat_addr,
    rt_job_last
  };

  function automatic logic [`VD_SLOT_W-1:0] advance(logic [`VD_SLOT_W-1:0] slot);
    return (slot == LAST_SLOT) ? '0 : slot + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      next_alloc  <= '0;
      next_retire <= '0;
      next_free   <= '0;
      allocated   <= '0;
      retired     <= '0;
      items_left  <= '0;
    end else begin
      if (fq_taken && fq_hdr) begin
        next_alloc            <= advance(next_alloc);
        cur_slot              <= next_alloc;
        cur_fmt               <= fq_fmt;
        cur_frac              <= fq_frac;
        allocated[next_alloc] <= 1'b1;
        expected[next_alloc]  <= fq_count;
        received[next_alloc]  <= '0;
        items_left            <= fq_count;
        header[next_alloc]    <= fq_header;
        cause[next_alloc]     <= fq_cause;
        zero_seen[next_alloc] <= 1'b0;
      end else if (fq_taken) begin
        items_left <= items_left - ONE;
      end
      if (hc_counted && pc_counted && hc_slot == pc_slot) begin
        received[hc_slot] <= received[hc_slot] + TWO;
        cause[hc_slot]    <= cause[hc_slot] | hc_cause | pc_cause;
        zero_seen[hc_slot] <= zero_seen[hc_slot] | hc_zero;
      end else begin
        if (hc_counted) begin
          received[hc_slot]  <= received[hc_slot] + ONE;
          cause[hc_slot]     <= cause[hc_slot] | hc_cause;
          zero_seen[hc_slot] <= zero_seen[hc_slot] | hc_zero;
        end
        if (pc_counted) begin
          received[pc_slot] <= received[pc_slot] + ONE;
          cause[pc_slot]    <= cause[pc_slot] | pc_cause;
        end
      end
      if (rt_taken) begin
        next_retire      <= advance(next_retire);
        retired[rt_slot] <= 1'b1;
      end
      if (rt_free_valid) begin
        next_free               <= advance(next_free);
        allocated[rt_free_slot] <= 1'b0;
        retired[rt_free_slot]   <= 1'b0;
      end
    end
  end

  // The oldest unretired bag, once complete, is offered within a few cycles.
  wire head_complete = allocated[next_retire] && !retired[next_retire] &&
      received[next_retire] == expected[next_retire];
  wire head_offered = rt_valid && rt_slot == next_retire;

  always_ff @(posedge clk) begin
    if (!rst_n || abort || !head_complete || head_offered) begin
      retire_wait <= '0;
    end else begin
      retire_wait <= retire_wait + 1'b1;
    end
  end

  // HELPERS
  wire [PAYLOAD_HQ_W-1:0] hq_payload = {
    hq_slot, hq_gen, hq_bank, hq_table, hq_mode, hq_fmt, hq_frac, hq_key, hq_weight, hq_flag
  };
  wire [PAYLOAD_RT_W-1:0] rt_payload = {
    rt_slot,
    rt_bank,
    rt_table,
    rt_mode,
    rt_fmt,
    rt_beats,
    rt_elems,
    rt_cause,
    rt_count,
    rt_zero_seen,
    rt_emb_addr,
    rt_stat_addr,
    rt_job_last
  };
  wire same_slot = hc_counted && pc_counted && hc_slot == pc_slot;
  wire [`VD_LEN_W:0] step = {1'b0, same_slot ? TWO : ONE};
  wire [`VD_LEN_W:0] hc_total = {1'b0, received[hc_slot]} + step;
  wire [`VD_LEN_W:0] pc_total = {1'b0, received[pc_slot]} + step;
  wire hq_waiting = hq_valid && !hq_ready && !abort;
  wire rt_waiting = rt_valid && !rt_ready && !abort;

  // HANDSHAKES
  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) !$isunknown(
      {fq_ready, hq_valid, rt_valid, oldest_valid, idle, cur_gen}
  ));

  // Items pass straight through, so these also hold the fetcher to its side of the channel.
  hq_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) hq_waiting |=> hq_valid || abort);

  hq_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) hq_waiting |=> abort || $stable(
      hq_payload
  ));

  rt_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) rt_waiting |=> rt_valid);

  rt_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) rt_waiting |=> $stable(
      rt_payload
  ));

  // RING ORDER
  hq_in_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      hq_valid |-> hq_slot == cur_slot && hq_gen == cur_gen && allocated[cur_slot]);

  hq_format_of_bag :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      hq_valid |-> hq_fmt == cur_fmt && hq_frac == cur_frac);

  // BAG FRAMING
  header_after_items :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) fq_valid && fq_hdr |-> items_left == '0);

  items_after_header :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) fq_valid && !fq_hdr |-> items_left != '0);

  header_needs_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) hdr_accept |-> !allocated[next_alloc]);

  // SLOT ORDER AND COUNTS
  retire_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) rt_valid |-> rt_slot == next_retire);

  retire_complete :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      rt_valid |-> allocated[rt_slot] && received[rt_slot] == rt_count &&
      expected[rt_slot] == rt_count);

  hc_within_count :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      hc_counted |-> hc_total <= {1'b0, expected[hc_slot]});

  pc_within_count :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      pc_counted |-> pc_total <= {1'b0, expected[pc_slot]});

  hc_names_live_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      hc_counted |-> allocated[hc_slot] && !retired[hc_slot]);

  pc_names_live_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      pc_counted |-> allocated[pc_slot] && !retired[pc_slot]);

  retire_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      rt_valid |-> rt_header == header[rt_slot] && rt_cause == cause[rt_slot] &&
      rt_zero_seen == zero_seen[rt_slot]);

  retire_progress :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) retire_wait <= RETIRE_BOUND);

  free_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      rt_free_valid |-> rt_free_slot == next_free && retired[rt_free_slot]);

  oldest_live :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      oldest_valid |-> allocated[oldest_slot] && !retired[oldest_slot]);

  // RETIREMENT FIFO AND HEADER RAM
  rt_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) fetch_valid_reg |-> rt_in_ready);

  rt_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) rt_valid |-> rt_count_used != '0);

  header_ram_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      !(hdr_accept && launch && alloc_index == launch_index));

  // SLOT RING
  // The design's side of the formal proof's invariants. Slots run, in ring order from the
  // oldest launched one, through the retirement FIFO, the header fetch and the unlaunched
  // slots up to the allocation pointer.
  function automatic int ring_slot(int slot);
    return ((slot % NUM_SLOTS) + NUM_SLOTS) % NUM_SLOTS;
  endfunction

  wire [RT_COUNT_W:0] launched = {1'b0, rt_count_used} + {{RT_COUNT_W{1'b0}}, fetch_valid_reg};
  wire [`VD_SLOT_W-1:0] ring_alloc = `VD_SLOT_W'(ring_slot(
      int'(launch_ptr_reg) + int'(unlaunched_reg)
  ));
  wire [`VD_SLOT_W-1:0] ring_fetch = `VD_SLOT_W'(ring_slot(int'(launch_ptr_reg) - 1));
  wire [`VD_SLOT_W-1:0] ring_head = `VD_SLOT_W'(ring_slot(int'(launch_ptr_reg) - int'(launched)));
  wire [`VD_SLOT_W:0] busy_count = (`VD_SLOT_W + 1)'($countones(busy_reg));
  wire [`VD_SLOT_W:0] busy_needed = unlaunched_reg + (`VD_SLOT_W + 1)'(launched);

  alloc_pointer_in_step :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      alloc_ptr_reg == next_alloc && busy_reg == allocated[NUM_SLOTS-1:0]);

  launch_pointer_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      int'(launch_ptr_reg) < NUM_SLOTS && int'(unlaunched_reg) <= NUM_SLOTS &&
      ring_alloc == alloc_ptr_reg);

  held_slots_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) busy_needed <= busy_count);

  fetch_slot_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) fetch_valid_reg |-> fetch_slot_reg == ring_fetch);

  rt_slot_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) rt_valid |-> rt_slot == ring_head);

  hits_on_held_slots :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      (!hc_hit_reg || allocated[hc_slot_reg]) &&
      (!pc_hit_reg || allocated[pc_slot_reg]));

  // ABORT
  abort_steps_generation :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) abort |=> cur_gen == $past(
      cur_gen
  ) + 1'b1 && idle);

  abort_blocks_input :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) abort |-> !fq_ready && !hq_valid);

  // COVER POINTS
  c_slots_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_seq.fq_valid && vd_seq.fq_hdr && !vd_seq.alloc_free);

  c_two_outcomes_one_slot :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) |(vd_seq.hc_hits & vd_seq.pc_hits));

  c_launch_waits_room :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_seq.oldest_valid && vd_seq.launch_done && !vd_seq.rt_room);

  c_retire_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q) !vd_seq.rt_in_ready);

  c_stale_outcome :
  cover property (@(posedge clk) disable iff (!rst_n || !rst_q)
                vd_seq.pc_valid && vd_seq.pc_gen != vd_seq.cur_gen_reg);

endmodule

bind vd_seq vd_seq_sva #(
    .NUM_SLOTS (NUM_SLOTS),
    .SLOT_AW   (SLOT_AW),
    .RT_COUNT_W(RT_COUNT_W)
) u_sva (.*);
