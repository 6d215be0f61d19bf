// Cross-unit invariants of the main path, the cache and the interaction path, bound to vd_top.
`include "vd_defines.vh"

module vd_top_sva #(
    parameter int NUM_SLOTS     = 64,
    parameter int CACHE_KB      = 256,
    parameter int INDEX_W       = 8,
    parameter int RET_BOUND     = 48,
    parameter int MAX_FANOUT    = 32,
    parameter int FEATURE_BANKS = 4,
    parameter int ROW_PORTS     = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    abort,
    input logic                    fq_valid,
    input logic                    fq_ready,
    input logic                    fq_hdr,
    input logic [            10:0] fq_count,
    input logic [ `VD_BEATS_W-1:0] fq_beats,
    input logic                    fq_nibble,           // the bag's table holds INT4 rows
    input logic [  `VD_ADDR_W-1:0] fq_emb_addr,
    input logic [ `VD_CAUSE_W-1:0] fq_cause,
    input logic                    rq_valid,
    input logic                    rq_ready,
    input logic [  `VD_SLOT_W-1:0] rq_slot,
    input logic [   `VD_GEN_W-1:0] rq_gen,
    input logic                    mq_valid,
    input logic                    mq_ready,
    input logic [  `VD_SLOT_W-1:0] mq_slot,
    input logic [   `VD_GEN_W-1:0] mq_gen,
    input logic                    wb_valid,
    input logic                    wb_ready,
    input logic [  `VD_SLOT_W-1:0] wb_slot,
    input logic [   `VD_GEN_W-1:0] wb_gen,
    input logic                    wb_last,
    input logic                    hb_valid,
    input logic                    hb_ready,
    input logic [  `VD_SLOT_W-1:0] hb_slot,
    input logic [   `VD_GEN_W-1:0] hb_gen,
    input logic [ `VD_CAUSE_W-1:0] hb_cause,
    input logic                    hb_last,
    input logic                    hc_valid,
    input logic [  `VD_SLOT_W-1:0] hc_slot,
    input logic [   `VD_GEN_W-1:0] hc_gen,
    input logic                    pc_valid,
    input logic [  `VD_SLOT_W-1:0] pc_slot,
    input logic [   `VD_GEN_W-1:0] pc_gen,
    input logic [   `VD_GEN_W-1:0] cur_gen,
    input logic                    oldest_valid,
    input logic [  `VD_SLOT_W-1:0] oldest_slot,
    input logic                    rt_valid,
    input logic                    rt_ready,
    input logic [  `VD_SLOT_W-1:0] rt_slot,
    input logic [            10:0] rt_count,
    input logic [  `VD_ADDR_W-1:0] rt_emb_addr,
    input logic [ `VD_CAUSE_W-1:0] rt_cause,
    input logic                    aborting,
    input logic                    ij_valid,
    input logic                    ij_ready,
    input logic                    ij_bank,
    input logic                    iw_valid,
    input logic                    iw_ready,
    input logic                    iw_last,
    input logic                    iw_bank,
    input logic                    iw_job_last,
    input logic [`VD_BUS_ID_W-1:0] m_axi_awid,
    input logic                    m_axi_awvalid,
    input logic                    m_axi_awready,
    input logic [`VD_BUS_ID_W-1:0] m_axi_bid,
    input logic                    m_axi_bvalid,
    input logic                    m_axi_bready,
    input logic                    rec_valid,
    input logic                    rec_ready,
    input logic                    rec_bank,
    input logic                    dn_valid,
    input logic                    dn_last,
    input logic                    dn_release,
    input logic                    row_rvalid,
    input logic                    row_rready,
    input logic [     INDEX_W-1:0] row_rid,
    input logic                    row1_rvalid,
    input logic                    row1_rready,
    input logic [     INDEX_W-1:0] row1_rid,
    input logic                    row_arready,
    input logic                    row1_arvalid,
    input logic                    row1_arready,
    input logic                    cam_alloc,
    input logic                    cam_append,
    input logic [     INDEX_W-1:0] cam_target,
    input logic [  `VD_SLOT_W-1:0] cam_slot,
    input logic [   `VD_GEN_W-1:0] cam_gen,
    input logic                    timeout_pop,
    input logic [     INDEX_W-1:0] timeout_entry,
    input logic                    tj_valid,
    input logic                    tj_ready,
    input logic [             5:0] tj_features,
    input logic [            15:0] tj_samples,
    input logic                    fe_valid,
    input logic                    fe_ready,
    input logic                    fe_last,
    input logic                    clr_counters,
    input logic [            31:0] cnt_tile_stall,
    input logic                    m_axi_arvalid,
    input logic                    m_axi_arready,
    input logic                    s_axil_awready,
    input logic                    s_axil_wready,
    input logic                    s_axil_bvalid,
    input logic                    s_axil_arready,
    input logic                    s_axil_rvalid,
    input logic                    m_axi_row0_arvalid,
    input logic                    m_axi_rready,
    input logic                    m_axi_wvalid,
    input logic                    irq
);

  // RESET FROM THE PIN
  // The core takes rst_n through RESET_DEPTH registers, and the port VALID and READY flops are
  // held until the core's last reset edge. The books below follow the port flops, so events of
  // the cycles before the core's reset are dropped with it.
  localparam int RESET_DEPTH = 2;
  logic [RESET_DEPTH+1:0] rst_low;  // rst_n low at the previous edges, the latest in bit 0
  logic clocked;  // the outputs hold their power-up values until the first edge
  initial begin
    rst_low = '1;
    clocked = 1'b0;
  end
  always @(posedge clk) begin
    rst_low <= {rst_low[RESET_DEPTH:0], !rst_n};
    clocked <= 1'b1;
  end

  wire ports_held = !rst_n || |rst_low[RESET_DEPTH-1:0];

  // Kept off one edge past the core's reset for checks that look back a cycle. The disable
  // condition is evaluated on current values, so it covers the edge before the pulse as well.
  wire checks_off = !rst_n || |rst_low;

  wire port_handshakes = s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready ||
      s_axil_rvalid || m_axi_row0_arvalid || row_rready || row1_arvalid || row1_rready ||
      m_axi_arvalid || m_axi_rready || m_axi_awvalid || m_axi_wvalid || m_axi_bready;

  a_reset_ports_quiet :
  assert property (@(posedge clk) clocked && |rst_low[RESET_DEPTH:0] |-> !port_handshakes)
  else $error("vd_top_sva: a port VALID or READY high in reset");

  a_reset_irq_low :
  assert property (@(posedge clk) clocked && |rst_low[RESET_DEPTH:0] |-> !irq)
  else $error("vd_top_sva: irq high in reset");

  // The slave is idle after reset, so all three readies rise at the first edge out of it
  a_reset_slave_ready :
  assert property (@(posedge clk) rst_low == 1 << (RESET_DEPTH + 1) |->
      s_axil_awready && s_axil_wready && s_axil_arready)
  else $error("vd_top_sva: register slave not ready in the fourth cycle after reset");

  a_reset_stream_ready :
  assert property (@(posedge clk) clocked && rst_low[RESET_DEPTH:0] == '0 |->
      m_axi_rready && m_axi_bready)
  else $error("vd_top_sva: 256-bit port RREADY or BREADY low after reset");

  c_reset_pulse_1 :
  cover property (@(posedge clk) rst_n && rst_low[1:0] == 2'b01);

  c_reset_pulse_2 :
  cover property (@(posedge clk) rst_n && rst_low[2:0] == 3'b011);

  c_reset_pulse_3 :
  cover property (@(posedge clk) rst_n && rst_low[3:0] == 4'b0111);

  // HEADER ORDER
  typedef struct {
    logic [10:0] count;
    logic [`VD_ADDR_W-1:0] emb_addr;
    logic [`VD_CAUSE_W-1:0] cause;
    int unsigned slot;
    int unsigned beats;  // row beats R, half the output beats for the INT4 formats
    bit int4;
  } bag_t;

  bag_t bags_q[$];
  int unsigned reads_issued[64];  // indexed by the 6-bit slot, whatever NUM_SLOTS is
  int unsigned reads_done[64];
  int unsigned misses_out[64];  // requests the cache passed to the miss tracker
  int unsigned hits_out[64];  // requests the cache answered, counted at their last hit beat
  int unsigned walker_done[64];  // outcomes the walker sent for misses
  int unsigned direct_done[64];
  int unsigned cycle;
  int unsigned next_slot;  // slots are allocated in ring order from 0 after reset or abort

  wire hdr_fire = fq_valid && fq_ready && fq_hdr;
  wire rq_fire = rq_valid && rq_ready;
  wire mq_fire = mq_valid && mq_ready && mq_gen == cur_gen;
  wire hit_done = hb_valid && hb_ready && hb_last && hb_gen == cur_gen;
  wire walk_done = wb_valid && wb_ready && wb_last && wb_gen == cur_gen;
  wire rq_now = rq_fire && rq_gen == cur_gen;
  wire rt_fire = rt_valid && rt_ready;

  always_ff @(posedge clk) begin
    if (ports_held || abort) begin
      bags_q.delete();
      for (int i = 0; i < 64; i++) begin
        reads_issued[i] <= 0;
        reads_done[i]   <= 0;
        direct_done[i]  <= 0;
        misses_out[i]   <= 0;
        hits_out[i]     <= 0;
        walker_done[i]  <= 0;
      end
      cycle <= 0;
      next_slot <= 0;
    end else begin
      cycle <= cycle + 1;
      if (hdr_fire) begin
        bags_q.push_back('{count: fq_count, emb_addr: fq_emb_addr, cause: fq_cause,
                         slot: next_slot, beats: fq_nibble ? 32'(fq_beats) / 2 : 32'(fq_beats),
                         int4: fq_nibble});
        next_slot <= (next_slot + 1) % NUM_SLOTS;
      end
      if (rq_fire && rq_gen == cur_gen) begin
        reads_issued[rq_slot] <= reads_issued[rq_slot] + 1;
      end

      // Every request that enters the cache leaves it once, as a miss or as a hit
      if (mq_fire) begin
        misses_out[mq_slot] <= misses_out[mq_slot] + 1;
        assert (misses_out[mq_slot] + hits_out[mq_slot] < reads_issued[mq_slot] +
                ((rq_now && rq_slot == mq_slot) ? 1 : 0))
        else $error("vd_top_sva: slot %0d sent more misses than requests entered", mq_slot);
      end
      if (hit_done) begin
        hits_out[hb_slot] <= hits_out[hb_slot] + 1;
        assert (misses_out[hb_slot] + hits_out[hb_slot] + ((mq_fire && mq_slot == hb_slot) ? 1 : 0)
                < reads_issued[hb_slot] + ((rq_now && rq_slot == hb_slot) ? 1 : 0))
        else $error("vd_top_sva: slot %0d got more hits than requests entered", hb_slot);
      end
      if (walk_done) begin
        walker_done[wb_slot] <= walker_done[wb_slot] + 1;
        assert (walker_done[wb_slot] < misses_out[wb_slot] + ((mq_fire && mq_slot == wb_slot) ? 1 : 0))
        else $error("vd_top_sva: slot %0d got a walker outcome without a miss", wb_slot);
      end
      if (hc_valid && hc_gen == cur_gen) begin
        direct_done[hc_slot] <= direct_done[hc_slot] + 1;
      end
      if (pc_valid && pc_gen == cur_gen) begin
        reads_done[pc_slot] <= reads_done[pc_slot] + 1;

        // A read reports one outcome per requesting bag, never more
        assert (reads_done[pc_slot] < reads_issued[pc_slot] || (rq_fire && rq_slot == pc_slot))
        else $error("vd_top_sva: slot %0d got more read outcomes than reads issued", pc_slot);
      end
      if (rt_fire) begin
        // Bags retire in header order with exactly their length of contributions
        assert (bags_q.size() > 0)
        else $error("vd_top_sva: retirement without a bag header");
        if (bags_q.size() > 0) begin
          assert (rt_count == bags_q[0].count && rt_emb_addr == bags_q[0].emb_addr)
          else
            $error(
                "vd_top_sva: retired bag out of order or short (count %0d/%0d addr %h/%h)",
                rt_count,
                bags_q[0].count,
                rt_emb_addr,
                bags_q[0].emb_addr
            );
          assert (32'(rt_slot) == bags_q[0].slot)
          else $error("vd_top_sva: retired slot %0d, expected %0d", rt_slot, bags_q[0].slot);
          assert ((rt_cause & bags_q[0].cause) == bags_q[0].cause)
          else $error("vd_top_sva: retired bag lost its header cause");
          void'(bags_q.pop_front());
        end
        assert (reads_done[rt_slot] == reads_issued[rt_slot])
        else
          $error(
              "vd_top_sva: slot %0d retired with %0d of %0d read outcomes",
              rt_slot,
              reads_done[rt_slot],
              reads_issued[rt_slot]
          );
        assert (reads_done[rt_slot] + direct_done[rt_slot] == 32'(rt_count))
        else $error("vd_top_sva: slot %0d contributions do not add up to its count", rt_slot);

        // Hit contributions are counted by the pool like the walker's
        assert (misses_out[rt_slot] + hits_out[rt_slot] == reads_issued[rt_slot] &&
                walker_done[rt_slot] == misses_out[rt_slot] &&
                reads_done[rt_slot] == walker_done[rt_slot] + hits_out[rt_slot])
        else
          $error(
              "vd_top_sva: slot %0d retired with %0d requests, %0d misses, %0d hits, %0d walker and %0d pool outcomes",
              rt_slot,
              reads_issued[rt_slot],
              misses_out[rt_slot],
              hits_out[rt_slot],
              walker_done[rt_slot],
              reads_done[rt_slot]
          );
        reads_issued[rt_slot] <= 0;
        reads_done[rt_slot]   <= 0;
        direct_done[rt_slot]  <= 0;
        misses_out[rt_slot]   <= 0;
        hits_out[rt_slot]     <= 0;
        walker_done[rt_slot]  <= 0;
      end
    end
  end

  // RETIREMENT OFFER
  // The oldest bag is offered for retirement within RET_BOUND cycles of its last outcome.
  logic [15:0] complete_age;
  always_ff @(posedge clk) begin
    if (ports_held || abort) begin
      complete_age <= '0;
    end else if (bags_q.size() > 0 && !rt_valid &&
                 reads_done[bags_q[0].slot] == reads_issued[bags_q[0].slot] &&
                 reads_done[bags_q[0].slot] + direct_done[bags_q[0].slot] == 32'(bags_q[0].count)) begin
      complete_age <= complete_age + 1'b1;
    end else begin
      complete_age <= '0;
    end
  end

  a_retire_offer :
  assert property (@(posedge clk) disable iff (checks_off) 32'(complete_age) <= RET_BOUND)
  else $error("vd_top_sva: oldest bag complete but not offered within %0d cycles", RET_BOUND);

  // OLDEST BAG BOUND
  // The interval starts at the last of these events: the bag becomes the oldest incomplete bag,
  // a request of the bag leaves the hash unit or merges into a read, a beat of a read serving
  // the bag is accepted on the row port, and a timeout walk of such a read starts. It ends
  // when the bag's last outcome is counted.
  // Beats that can reach the walker ahead of the bag's last beat, that one included: the beat
  // register and each port's R slice. The arbiter alternates, so of the other port's beats only
  // the two its slice held can pass.
  localparam int WAITING_BEATS = 1 + 2 * ROW_PORTS;
  localparam int WALK_RECORDS = (1 + 2 * WAITING_BEATS) * MAX_FANOUT + 3;  // a timeout walk each
  localparam int RETURN_FIFO = 16;
  localparam int POOL_STAGES = 32;
  localparam int DEQ_STAGES = 10;  // Q, five stages that can each wait a readout cycle
  localparam int KEEP_DECISION = 70;  // cancelled early walk, then a full walk of 64 tables
  localparam int TAG_WRITES = WAITING_BEATS + 3;  // first beats from the ports to fill stage 3

  // Readout takes every other cycle of the accumulator port while bags ahead of the oldest
  // retire, so the beats to deliver are counted twice. R is the longest row of the bags in
  // flight, because hit rows of younger bags can be ahead of the bag's own. An INT4 beat takes
  // two pool passes, so while any bag in flight reads an INT4 table the walker's records, the
  // hit beats and the return FIFO count twice.
  function automatic int unsigned oldest_bound(int unsigned beats, bit int4);
    int unsigned walk;
    int unsigned hits;
    int unsigned fifo;
    walk = int4 ? 2 * WALK_RECORDS : WALK_RECORDS;
    fifo = int4 ? 2 * RETURN_FIFO : RETURN_FIFO;
    if (CACHE_KB == 0) return 2 * (walk + fifo) + POOL_STAGES + DEQ_STAGES;
    hits = (11 * beats + 6) * (int4 ? 2 : 1);
    return 2 * (walk + hits + ((walk > hits) ? walk : hits) + fifo) + POOL_STAGES + DEQ_STAGES +
        KEEP_DECISION + TAG_WRITES;
  endfunction

  logic [63:0] entry_slots[2**INDEX_W];  // slots each miss entry serves in the current generation
  int unsigned last_event[64];
  int unsigned oldest_since[64];
  int prev_oldest;
  int unsigned prev_beats;
  bit prev_int4;
  int unsigned worst_oldest;
  int unsigned worst_bound;
  int smallest_margin;

  function automatic bit bag_complete(bag_t bag);
    return reads_done[bag.slot] == reads_issued[bag.slot] &&
        reads_done[bag.slot] + direct_done[bag.slot] == 32'(bag.count);
  endfunction

  always_ff @(posedge clk) begin
    if (ports_held || abort) begin
      foreach (entry_slots[e]) entry_slots[e] <= '0;
      if (ports_held) begin
        worst_oldest <= 0;
        worst_bound <= 0;
        smallest_margin <= 1 << 30;
      end
      foreach (last_event[s]) begin
        last_event[s]   <= 0;
        oldest_since[s] <= 0;
      end
      prev_oldest <= -1;
    end else begin
      automatic int oldest = -1;
      automatic int unsigned beats = 0;
      automatic bit int4 = 0;
      if (rq_now) last_event[rq_slot] <= cycle;
      if (hc_valid && hc_gen == cur_gen) last_event[hc_slot] <= cycle;
      if (cam_alloc && cam_gen == cur_gen) begin
        entry_slots[cam_target] <= 64'd1 << cam_slot;
        last_event[cam_slot] <= cycle;
      end
      if (cam_append && cam_gen == cur_gen) begin
        entry_slots[cam_target] <= entry_slots[cam_target] | (64'd1 << cam_slot);
        last_event[cam_slot] <= cycle;
      end
      if (row_rvalid && row_rready) begin
        for (int s = 0; s < 64; s++) if (entry_slots[row_rid][s]) last_event[s] <= cycle;
      end
      if (row1_rvalid && row1_rready) begin
        for (int s = 0; s < 64; s++) if (entry_slots[row1_rid][s]) last_event[s] <= cycle;
      end
      if (timeout_pop) begin
        for (int s = 0; s < 64; s++) if (entry_slots[timeout_entry][s]) last_event[s] <= cycle;
      end

      foreach (bags_q[i]) begin
        if (!bag_complete(bags_q[i])) begin
          oldest = bags_q[i].slot;
          beats  = bags_q[i].beats;
          int4   = bags_q[i].int4;
          break;
        end
      end
      if (oldest != prev_oldest) begin
        if (oldest >= 0) oldest_since[oldest] <= cycle;

        // The previous oldest bag stops being oldest only by completing
        if (prev_oldest >= 0) begin
          automatic
          int unsigned
          start = oldest_since[prev_oldest] > last_event[prev_oldest] ?
              oldest_since[prev_oldest] : last_event[prev_oldest];
          automatic int unsigned age = cycle - start;
          automatic int unsigned longest = prev_beats;
          automatic bit any_int4 = prev_int4;
          automatic int unsigned bound;
          foreach (bags_q[i]) begin
            if (bags_q[i].beats > longest) longest = bags_q[i].beats;
            any_int4 |= bags_q[i].int4;
          end
          bound = oldest_bound(longest, any_int4);
          if (age > worst_oldest) worst_oldest <= age;
          if (int'(bound) - int'(age) < smallest_margin) begin
            smallest_margin <= int'(bound) - int'(age);
            worst_bound <= bound;
          end
          a_oldest_bound :
          assert (age <= bound)
          else
            $error(
                "vd_top_sva: oldest bag of slot %0d completed %0d cycles after its last event, bound %0d",
                prev_oldest,
                age,
                bound
            );
        end
      end
      prev_oldest <= oldest;
      prev_beats  <= beats;
      prev_int4   <= int4;
    end
  end

  final begin
    $display("vd_top_sva: oldest bags completed at most %0d cycles after their last event",
             worst_oldest);
    if (worst_bound != 0) begin
      $display("vd_top_sva: smallest oldest-bag margin %0d cycles, bound %0d", smallest_margin,
               worst_bound);
    end
  end

  // READS AFTER AN ABORT
  // Only the two reads of the AR queue and the one held by each of the three fetch streams and
  // the descriptor loader may still go out on the 256-bit port once an abort has started.
  localparam int ABORT_READS = 6;
  int unsigned reads_after_abort;

  always_ff @(posedge clk) begin
    if (ports_held || abort) begin
      reads_after_abort <= 0;
    end else if (aborting && m_axi_arvalid && m_axi_arready) begin
      reads_after_abort <= reads_after_abort + 1;
      a_abort_reads :
      assert (reads_after_abort < ABORT_READS)
      else $error("vd_top_sva: more than %0d 256-bit reads issued during an abort", ABORT_READS);
    end
  end

  // ROW READS AFTER AN ABORT
  // Each row port may still issue the two bursts of its AR slice and a split row's second half
  // once an abort has started. The read master withdraws the reads queued behind them.
  localparam int ABORT_ROW_ARS = 3;
  int unsigned row_ars_after_abort[2];

  always_ff @(posedge clk) begin
    if (ports_held || !aborting) begin
      row_ars_after_abort[0] <= 0;
      row_ars_after_abort[1] <= 0;
    end else begin
      if (m_axi_row0_arvalid && row_arready) begin
        row_ars_after_abort[0] <= row_ars_after_abort[0] + 1;
        a_abort_row0_ars :
        assert (row_ars_after_abort[0] < ABORT_ROW_ARS)
        else $error("vd_top_sva: more than %0d row ARs on port 0 during an abort", ABORT_ROW_ARS);
      end
      if (row1_arvalid && row1_arready) begin
        row_ars_after_abort[1] <= row_ars_after_abort[1] + 1;
        a_abort_row1_ars :
        assert (row_ars_after_abort[1] < ABORT_ROW_ARS)
        else $error("vd_top_sva: more than %0d row ARs on port 1 during an abort", ABORT_ROW_ARS);
      end
    end
  end

  generate
    if (ROW_PORTS == 1) begin : g_one_port
      a_row1_quiet :
      assert property (@(posedge clk) disable iff (checks_off) !row1_arvalid && !row1_rready)
      else $error("vd_top_sva: row port 1 active in a one-port build");
    end
  endgenerate

  // TILE STALL COUNT
  // Cycles in which an interaction beat waits at the tile while a tile job is active and all
  // feature banks hold samples, counted from the tile's handshakes. A bank fills at a sample's
  // last feature beat and empties one cycle before its dn_release pulse.
  logic tile_job_active;
  int unsigned tile_features;
  int unsigned tile_samples;
  int unsigned tile_feature;
  int unsigned tile_sample;
  int unsigned banks_full;
  logic [31:0] tile_stalls;

  wire fe_fire = fe_valid && fe_ready;
  wire tile_sample_done = fe_fire && fe_last && tile_feature == tile_features - 1;
  wire [31:0] banks_now = banks_full - (dn_release ? 1 : 0);
  wire tile_stall = fe_valid && !abort && tile_job_active && banks_now == FEATURE_BANKS;

  always_ff @(posedge clk) begin
    if (ports_held || abort) begin
      tile_job_active <= 1'b0;
      tile_feature    <= 0;
      tile_sample     <= 0;
      banks_full      <= 0;
    end else begin
      if (tj_valid && tj_ready) begin
        tile_job_active <= 1'b1;
        tile_features   <= (32'(tj_features) % 32 == 0) ? 32 : 32'(tj_features) % 32;
        tile_samples    <= 32'(tj_samples);
        tile_sample     <= 0;
      end
      if (fe_fire && fe_last) tile_feature <= tile_sample_done ? 0 : tile_feature + 1;
      if (tile_sample_done) begin
        tile_sample <= tile_sample + 1;
        if (tile_sample == tile_samples - 1) tile_job_active <= 1'b0;
      end
      banks_full <= banks_now + (tile_sample_done ? 1 : 0);
      assert (banks_now + (tile_sample_done ? 1 : 0) <= FEATURE_BANKS)
      else $error("vd_top_sva: more than %0d feature banks hold samples", FEATURE_BANKS);
    end
  end

  // The interaction path counts the samples the tile takes on its own, for the dense reads.
  a_sample_taken :
  assert property (@(posedge clk) disable iff (checks_off) !abort && !$past(
      abort
  ) |-> vd_top.u_inter.sample_taken_reg == $past(
      tile_sample_done
  ));

  // A counter clear drops the events of its own cycle, as the register does. A testbench that
  // preloads CNT_TILE_STALL writes the same value here, so this block is not always_ff.
  /* verilator lint_off MULTIDRIVEN */
  always @(posedge clk) begin
    if (ports_held || clr_counters) begin
      tile_stalls <= '0;
    end else if (tile_stall) begin
      tile_stalls <= tile_stalls + 1'b1;
    end
  end
  /* verilator lint_on MULTIDRIVEN */

  final begin
    $display("vd_top_sva: %0d tile stall cycles since the last counter clear", tile_stalls);
  end

  a_tile_stall_count :
  assert property (@(posedge clk) disable iff (checks_off) cnt_tile_stall == tile_stalls)
  else
    $error(
        "vd_top_sva: CNT_TILE_STALL %0d, %0d stall cycles counted from the handshakes",
        cnt_tile_stall,
        tile_stalls
    );

  // The oldest slot the credit reserve sees is a bag in flight
  always_ff @(posedge clk) begin
    if (!ports_held && !abort && oldest_valid) begin
      automatic bit found = 1'b0;
      foreach (bags_q[i]) if (bags_q[i].slot == 32'(oldest_slot)) found = 1'b1;
      assert (found)
      else $error("vd_top_sva: oldest slot %0d holds no bag in flight", oldest_slot);
    end
  end

  a_hit_data :
  assert property (@(posedge clk) disable iff (checks_off) hb_valid |-> hb_cause == '0)
  else $error("vd_top_sva: hit beat with a cause");

  a_rt_valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(rt_valid));

  // An abort may withdraw a retirement offer, so the hold rule yields to it
  a_rt_hold :
  assert property (@(posedge clk) disable iff (checks_off)
                   rt_valid && !rt_ready && !abort |=> abort || (rt_valid && $stable(
      rt_slot
  )));

  // INTERACTION OUTPUT BEFORE THE RECORD
  // Interaction bursts reach the bus in the order they left the interaction path, and
  // their responses come back in that order, so each burst's bank is known at its B.
  // A job's record may only be asked for once its last interaction burst has its B.
  // An abort ends jobs without their interaction output, so the books restart after it.
  logic inter_open[2];
  logic inter_last_seen[2];
  int unsigned inter_pending[2];
  logic aw_bank_q[$];
  logic b_bank_q[$];
  int unsigned dense_held;

  always_ff @(posedge clk) begin
    if (ports_held || aborting) begin
      for (int b = 0; b < 2; b++) begin
        inter_open[b] <= 1'b0;
        inter_last_seen[b] <= 1'b0;
        inter_pending[b] <= 0;
      end
      aw_bank_q.delete();
      b_bank_q.delete();
      dense_held <= 0;
    end else begin
      if (ij_valid && ij_ready) begin
        assert (!inter_open[ij_bank])
        else $error("vd_top_sva: interaction job on bank %0d, which holds one", ij_bank);
        inter_open[ij_bank] <= 1'b1;
        inter_last_seen[ij_bank] <= 1'b0;
      end
      if (iw_valid && iw_ready && iw_last) begin
        aw_bank_q.push_back(iw_bank);
        if (iw_job_last) inter_last_seen[iw_bank] <= 1'b1;
      end
      if (m_axi_awvalid && m_axi_awready && m_axi_awid == `VD_WID_INTER) begin
        assert (aw_bank_q.size() > 0)
        else $error("vd_top_sva: interaction AW with no burst handed to the writer");
        if (aw_bank_q.size() > 0) b_bank_q.push_back(aw_bank_q.pop_front());
      end
      for (int b = 0; b < 2; b++) begin
        inter_pending[b] <= inter_pending[b] +
            ((iw_valid && iw_ready && iw_last && iw_bank == b[0]) ? 1 : 0) -
            ((m_axi_bvalid && m_axi_bready && m_axi_bid == `VD_WID_INTER && b_bank_q.size() > 0 &&
              b_bank_q[0] == b[0]) ? 1 : 0);
      end
      if (m_axi_bvalid && m_axi_bready && m_axi_bid == `VD_WID_INTER) begin
        assert (b_bank_q.size() > 0)
        else $error("vd_top_sva: interaction B with no burst on the bus");
        if (b_bank_q.size() > 0) void'(b_bank_q.pop_front());
      end
      if (rec_valid && rec_ready && inter_open[rec_bank]) begin
        assert (inter_last_seen[rec_bank] && inter_pending[rec_bank] == 0)
        else
          $error("vd_top_sva: record of bank %0d before its interaction writes are done", rec_bank);
        inter_open[rec_bank] <= 1'b0;
      end

      // the tile holds at most one dense vector per feature bank
      dense_held <= dense_held + ((dn_valid && dn_last) ? 1 : 0) - (dn_release ? 1 : 0);
      assert (dense_held <= FEATURE_BANKS)
      else $error("vd_top_sva: %0d dense vectors held by the tile", dense_held);
    end
  end

  // COVER POINTS
  c_abort_reads_outstanding :
  cover property (@(posedge clk) disable iff (checks_off) abort && !vd_top.mshr_idle);

  c_abort_write_burst :
  cover property (@(posedge clk) disable iff (checks_off) abort && vd_top.m_axi_wvalid);

  c_abort_interaction :
  cover property (@(posedge clk) disable iff (checks_off) abort && !vd_top.inter_idle);

  c_all_channels_busy :
  cover property (@(posedge clk) disable iff (checks_off)
                vd_top.m_axi_row0_rvalid && vd_top.m_axi_rvalid && vd_top.m_axi_wvalid);

endmodule

bind vd_top vd_top_sva #(
    .NUM_SLOTS(NUM_SLOTS),
    .CACHE_KB(CACHE_KB),
    .INDEX_W($clog2(NUM_READS)),
    .FEATURE_BANKS(FEATURE_BANKS),
    .ROW_PORTS(ROW_PORTS)
) u_top_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .abort             (abort),
    .fq_valid          (fq_valid),
    .fq_ready          (fq_ready),
    .fq_hdr            (fq_hdr),
    .fq_count          (fq_count),
    .fq_beats          (fq_beats),
    .fq_nibble         (fq_fmt[`VD_FMT_NIBBLE]),
    .fq_emb_addr       (fq_emb_addr),
    .fq_cause          (fq_cause),
    .rq_valid          (rq_valid),
    .rq_ready          (rq_ready),
    .rq_slot           (rq_slot),
    .rq_gen            (rq_gen),
    .mq_valid          (mq_valid),
    .mq_ready          (mq_ready),
    .mq_slot           (mq_slot),
    .mq_gen            (mq_gen),
    .wb_valid          (wb_valid),
    .wb_ready          (wb_ready),
    .wb_slot           (wb_slot),
    .wb_gen            (wb_gen),
    .wb_last           (wb_last),
    .hb_valid          (hb_valid),
    .hb_ready          (hb_ready),
    .hb_slot           (hb_slot),
    .hb_gen            (hb_gen),
    .hb_cause          (hb_cause),
    .hb_last           (hb_last),
    .hc_valid          (hc_valid),
    .hc_slot           (hc_slot),
    .hc_gen            (hc_gen),
    .pc_valid          (pc_valid),
    .pc_slot           (pc_slot),
    .pc_gen            (pc_gen),
    .cur_gen           (cur_gen),
    .oldest_valid      (oldest_valid),
    .oldest_slot       (oldest_slot),
    .rt_valid          (rt_valid),
    .rt_ready          (rt_ready),
    .rt_slot           (rt_slot),
    .rt_count          (rt_count),
    .rt_emb_addr       (rt_emb_addr),
    .rt_cause          (rt_cause),
    .aborting          (cmd_aborting),
    .ij_valid          (ij_valid),
    .ij_ready          (ij_ready),
    .ij_bank           (ij_bank),
    .iw_valid          (iw_valid),
    .iw_ready          (iw_ready),
    .iw_last           (iw_last),
    .iw_bank           (iw_bank),
    .iw_job_last       (iw_job_last),
    .m_axi_awid        (m_axi_awid),
    .m_axi_awvalid     (m_axi_awvalid),
    .m_axi_awready     (m_axi_awready),
    .m_axi_bid         (m_axi_bid),
    .m_axi_bvalid      (m_axi_bvalid),
    .m_axi_bready      (m_axi_bready),
    .rec_valid         (rec_valid),
    .rec_ready         (rec_ready),
    .rec_bank          (rec_bank),
    .dn_valid          (dn_valid),
    .dn_last           (dn_last),
    .dn_release        (dn_release),
    .row_rvalid        (m_axi_row0_rvalid),
    .row_rready        (m_axi_row0_rready),
    .row_rid           (m_axi_row0_rid[$clog2(NUM_READS)-1:0]),
    .row1_rvalid       (m_axi_row1_rvalid),
    .row1_rready       (m_axi_row1_rready),
    .row1_rid          (m_axi_row1_rid[$clog2(NUM_READS)-1:0]),
    .row_arready       (m_axi_row0_arready),
    .row1_arvalid      (m_axi_row1_arvalid),
    .row1_arready      (m_axi_row1_arready),
    .cam_alloc         (u_mshr.alloc),
    .cam_append        (u_mshr.append),
    .cam_target        (u_mshr.target),
    .cam_slot          (u_mshr.s2_slot),
    .cam_gen           (u_mshr.s2_gen),
    .timeout_pop       (u_mshr.timeout_pop),
    .timeout_entry     (u_mshr.timeout_entry),
    .tj_valid          (tj_valid),
    .tj_ready          (tj_ready),
    .tj_features       (tj_features),
    .tj_samples        (tj_samples),
    .fe_valid          (fe_valid),
    .fe_ready          (fe_ready),
    .fe_last           (fe_last),
    .clr_counters      (u_regs.clr_counters_reg),
    .cnt_tile_stall    (u_regs.count_reg[u_regs.C_TILE_STALL]),
    .m_axi_arvalid     (m_axi_arvalid),
    .m_axi_arready     (m_axi_arready),
    .s_axil_awready    (s_axil_awready),
    .s_axil_wready     (s_axil_wready),
    .s_axil_bvalid     (s_axil_bvalid),
    .s_axil_arready    (s_axil_arready),
    .s_axil_rvalid     (s_axil_rvalid),
    .m_axi_row0_arvalid(m_axi_row0_arvalid),
    .m_axi_rready      (m_axi_rready),
    .m_axi_wvalid      (m_axi_wvalid),
    .irq               (irq)
);
