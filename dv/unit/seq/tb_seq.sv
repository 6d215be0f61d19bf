// Unit testbench for the sequencer.
`include "vd_defines.vh"

module tb_seq #(
    parameter NUM_SLOTS = 64
);

  localparam BAGS = 4000;
  localparam ABORTS = 9;  // enough for the generation to wrap
  localparam MAX_DELAY = 60;
  localparam RETIRE_LATENCY = 4;
  localparam DRAIN_CYCLES = 3000;
  localparam WATCHDOG_CYCLES = 400000;

  reg                    clk;
  reg                    rst_n;
  reg                    abort;
  wire                   idle;
  wire [  `VD_GEN_W-1:0] cur_gen;

  reg                    fq_valid;
  wire                   fq_ready;
  reg                    fq_hdr;
  reg                    fq_bank;
  reg  [  `VD_TBL_W-1:0] fq_table;
  reg  [ `VD_MODE_W-1:0] fq_mode;
  reg  [  `VD_FMT_W-1:0] fq_fmt;
  reg  [ `VD_FRAC_W-1:0] fq_frac;
  reg  [`VD_BEATS_W-1:0] fq_beats;
  reg  [`VD_ELEMS_W-1:0] fq_elems;
  reg  [`VD_CAUSE_W-1:0] fq_cause;
  reg  [  `VD_LEN_W-1:0] fq_count;
  reg  [ `VD_ADDR_W-1:0] fq_emb_addr;
  reg  [ `VD_ADDR_W-1:0] fq_stat_addr;
  reg                    fq_job_last;
  reg  [  `VD_KEY_W-1:0] fq_key;
  reg  [  `VD_WGT_W-1:0] fq_weight;
  reg  [`VD_IFLAG_W-1:0] fq_flag;

  wire                   hq_valid;
  reg                    hq_ready;
  wire [ `VD_SLOT_W-1:0] hq_slot;
  wire [  `VD_GEN_W-1:0] hq_gen;
  wire                   hq_bank;
  wire [  `VD_TBL_W-1:0] hq_table;
  wire [ `VD_MODE_W-1:0] hq_mode;
  wire [  `VD_FMT_W-1:0] hq_fmt;
  wire [ `VD_FRAC_W-1:0] hq_frac;
  wire [  `VD_KEY_W-1:0] hq_key;
  wire [  `VD_WGT_W-1:0] hq_weight;
  wire [`VD_IFLAG_W-1:0] hq_flag;

  reg                    hc_valid;
  reg  [ `VD_SLOT_W-1:0] hc_slot;
  reg  [  `VD_GEN_W-1:0] hc_gen;
  reg  [`VD_CAUSE_W-1:0] hc_cause;
  reg                    hc_zero;

  reg                    pc_valid;
  reg  [ `VD_SLOT_W-1:0] pc_slot;
  reg  [  `VD_GEN_W-1:0] pc_gen;
  reg  [`VD_CAUSE_W-1:0] pc_cause;

  wire                   oldest_valid;
  wire [ `VD_SLOT_W-1:0] oldest_slot;

  wire                   rt_valid;
  reg                    rt_ready;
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
  reg                    rt_free_valid;
  reg  [ `VD_SLOT_W-1:0] rt_free_slot;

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

  // BAGS
  typedef struct {
    bit [`VD_KEY_W-1:0] key;
    bit [`VD_WGT_W-1:0] weight;
    bit                 flag;
  } item_t;

  class bag_c;
    bit                      bank;
    bit    [            5:0] table_index;
    bit    [ `VD_MODE_W-1:0] mode;
    bit    [`VD_BEATS_W-1:0] beats;
    bit    [  `VD_FMT_W-1:0] fmt;
    bit    [ `VD_FRAC_W-1:0] frac;
    bit    [`VD_ELEMS_W-1:0] elems;
    bit    [`VD_CAUSE_W-1:0] cause;
    bit    [           10:0] count;
    bit    [ `VD_ADDR_W-1:0] emb_addr;
    bit    [ `VD_ADDR_W-1:0] stat_addr;
    bit                      job_last;
    item_t                   items       [$];

    // filled in once the header is accepted
    int                      slot;
    bit    [  `VD_GEN_W-1:0] gen;
    int                      sent_items;
    int                      delivered;
    bit    [            7:0] cause_seen;
    bit                      zero_seen;

    // Bad bags carry their cause and no items. Lengths are mostly short, with a tail of long
    // bags that hold a slot for a long time.
    function void draw();
      int length;
      int choice;
      bank        = 1'($urandom);
      table_index = 6'($urandom);
      mode        = 2'($urandom);
      beats       = 4'($urandom_range(8, 1));
      fmt         = 2'($urandom);
      frac        = 5'($urandom_range(`VD_MAX_FRAC));
      elems       = 10'($urandom_range(64 * int'(beats), 1));
      emb_addr    = {$urandom, $urandom} & ~64'h3F;
      stat_addr   = {$urandom, $urandom} & ~64'h3;
      job_last    = ($urandom_range(19) == 0);
      cause       = '0;
      choice      = $urandom_range(19);
      case (choice)
        0: cause[`VD_CAUSE_BAD_LEN] = 1'b1;
        1: cause[`VD_CAUSE_BAD_OFFSETS] = 1'b1;
        2: cause = 8'(1 << `VD_CAUSE_BAD_TABLE) | 8'(($urandom_range(1)) << `VD_CAUSE_BAD_LEN);
        3: cause[`VD_CAUSE_FETCH] = 1'b1;
        default: ;
      endcase
      choice = $urandom_range(19);
      case (choice)
        0, 1: length = 0;
        2: length = $urandom_range(200, 41);
        3, 4, 5, 6, 7: length = $urandom_range(40, 5);
        default: length = $urandom_range(4, 1);
      endcase
      if (cause != 0) length = 0;
      count = 11'(length);
      items.delete();
      for (int index = 0; index < length; index++) begin
        items.push_back('{{$urandom, $urandom}, 8'($urandom), $urandom_range(15) == 0});
      end
      sent_items = 0;
      delivered  = 0;
      cause_seen = cause;
      zero_seen  = 1'b0;
    endfunction

    function bit complete();
      return delivered == int'(count);
    endfunction
  endclass

  // One outcome of one item, for either contribution port.
  class contribution_c;
    bag_c                   bag;
    bit   [ `VD_SLOT_W-1:0] slot;
    bit   [  `VD_GEN_W-1:0] gen;
    bit                     on_hc;
    bit   [`VD_CAUSE_W-1:0] cause;
    bit                     zero;
    int                     due;

    function void draw(bag_c owner, int now);
      int choice;
      bag   = owner;
      slot  = 6'(owner.slot);
      gen   = owner.gen;
      on_hc = ($urandom_range(2) == 0);
      cause = '0;
      zero  = 1'b0;
      if (on_hc) begin
        choice = $urandom_range(3);
        case (choice)
          0: cause[`VD_CAUSE_RANGE] = 1'b1;
          1: cause[`VD_CAUSE_FETCH] = 1'b1;
          default: zero = 1'b1;
        endcase
      end else begin
        choice = $urandom_range(9);
        case (choice)
          0: cause[`VD_CAUSE_ROW_ERR] = 1'b1;
          1: cause[`VD_CAUSE_ROW_TIMEOUT] = 1'b1;
          default: ;
        endcase
      end

      // a few very late ones keep old bags open while younger bags complete
      due = now +
          (($urandom_range(49) == 0) ? $urandom_range(400, 100) : $urandom_range(MAX_DELAY, 1));
    endfunction
  endclass

  typedef struct {
    int slot;
    int due;
  } release_t;

  // MODEL STATE
  bag_c live[$];  // allocated in order, removed when handed over on rt_*
  bag_c sending;  // bag on fq_*, header first
  bit sending_hdr;
  bit fq_taken;  // the presented header or item went in last cycle
  contribution_c pending[$];
  release_t releases[$];  // slots handed over, freed later and in order
  bit busy[NUM_SLOTS];
  int next_alloc;
  bit [`VD_GEN_W-1:0] gen;

  int cycle;
  int head_wait;
  int bags_made;
  int bags_retired;
  int errors;
  int checks;
  int same_slot_pairs;
  int old_gen_sent;
  int blocked_headers;
  int bad_bags_retired;
  int zero_rows_retired;
  int aborts_with_work;
  int rt_stalls;
  int wraps;
  int aborts_done;
  int abort_at[ABORTS];

  // TRAFFIC PATTERNS
  int fq_percent;
  int hq_percent;
  int rt_percent;
  int pattern_left;

  function automatic void next_pattern();
    int choice;
    fq_percent   = $urandom_range(100, 30);
    hq_percent   = $urandom_range(100, 30);
    rt_percent   = $urandom_range(100, 20);
    pattern_left = $urandom_range(400, 50);
    choice       = $urandom_range(9);
    if (choice == 0) rt_percent = 0;
    if (choice == 1) rt_percent = 100;

    // a long retirement stall fills every slot
    if (choice == 2) begin
      rt_percent   = 0;
      pattern_left = 1500;
    end
  endfunction

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // CHECKS
  task automatic fail(string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
  endtask

  // The oldest slot must be a live bag that is not handed over, with every older bag complete.
  task automatic check_oldest();
    int position;
    bit found;
    checks++;
    found = 1'b0;
    foreach (live[index]) begin
      if (live[index].slot == int'(oldest_slot)) begin
        found    = 1'b1;
        position = index;
        break;
      end
    end
    if (oldest_valid) begin
      if (!found) begin
        fail($sformatf("oldest slot %0d is not a live bag", oldest_slot));
        return;
      end
      for (int index = 0; index < position; index++) begin
        if (!live[index].complete()) begin
          fail($sformatf(
               "oldest slot %0d is behind incomplete slot %0d", oldest_slot, live[index].slot));
          return;
        end
      end
    end else begin
      foreach (live[index]) begin
        if (!live[index].complete()) begin
          fail($sformatf("no oldest slot while slot %0d is incomplete", live[index].slot));
          return;
        end
      end
    end
  endtask

  task automatic check_retire();
    bag_c bag;
    checks++;
    if (live.size() == 0) begin
      fail($sformatf("retirement of slot %0d with no live bag", rt_slot));
      return;
    end
    bag = live[0];
    if (!bag.complete()) begin
      fail($sformatf(
           "slot %0d offered with %0d of %0d contributions", rt_slot, bag.delivered, bag.count));
    end
    if (rt_slot !== 6'(bag.slot) || rt_bank !== bag.bank || rt_table !== bag.table_index ||
        rt_mode !== bag.mode || rt_beats !== bag.beats || rt_emb_addr !== bag.emb_addr ||
        rt_stat_addr !== bag.stat_addr || rt_job_last !== bag.job_last || rt_fmt !== bag.fmt ||
        rt_elems !== bag.elems) begin
      fail($sformatf(
           "retired header slot %0d bank %0d table %0d mode %0d beats %0d last %0d format %0d elements %0d, expected slot %0d bank %0d table %0d mode %0d beats %0d last %0d format %0d elements %0d",
           rt_slot,
           rt_bank,
           rt_table,
           rt_mode,
           rt_beats,
           rt_job_last,
           rt_fmt,
           rt_elems,
           bag.slot,
           bag.bank,
           bag.table_index,
           bag.mode,
           bag.beats,
           bag.job_last,
           bag.fmt,
           bag.elems
           ));
    end
    if (rt_cause !== bag.cause_seen || rt_count !== bag.count || rt_zero_seen !== bag.zero_seen)
    begin
      fail($sformatf(
           "slot %0d retired cause %h count %0d zero %b, expected %h %0d %b",
           rt_slot,
           rt_cause,
           rt_count,
           rt_zero_seen,
           bag.cause_seen,
           bag.count,
           bag.zero_seen
           ));
    end
  endtask

  // ONE CYCLE
  // Inputs are driven after the falling edge, the model is updated from the handshakes
  // seen just before the rising edge.
  task automatic run_cycle(bit make_bags, bit do_abort);
    contribution_c hc_pick;
    contribution_c pc_pick;
    int            hc_index;
    int            pc_index;
    int            candidates   [$];
    bit            expect_ready;
    bit            free_valid;
    int            free_slot;

    if (pattern_left == 0) next_pattern();
    pattern_left--;

    // outputs that depend on state only
    if (cur_gen !== gen) fail($sformatf("cur_gen %0d, expected %0d", cur_gen, gen));
    check_oldest();

    // A complete oldest bag reaches rt_* within four cycles of its last contribution.
    if (live.size() != 0 && live[0].complete() && !rt_valid) begin
      head_wait++;
      if (head_wait == RETIRE_LATENCY + 1) begin
        fail($sformatf("slot %0d complete but not offered", live[0].slot));
      end
    end else begin
      head_wait = 0;
    end
    if (idle !== (busy.sum() with (int'(item)) == 0)) begin
      fail($sformatf("idle %b with %0d busy slots", idle, busy.sum() with (int'(item))));
    end

    // fetcher side, holding a presented header or item until it is taken
    if (sending == null && make_bags && bags_made < BAGS) begin
      sending = new();
      sending.draw();
      sending_hdr = 1'b1;
      bags_made++;
    end
    if (fq_taken || sending == null) fq_valid = 1'b0;
    if (sending != null && !fq_valid) fq_valid = ($urandom_range(99) < fq_percent);
    if (sending != null) begin
      fq_hdr       = sending_hdr;
      fq_bank      = sending.bank;
      fq_table     = sending.table_index;
      fq_mode      = sending.mode;
      fq_beats     = sending.beats;
      fq_fmt       = sending.fmt;
      fq_frac      = sending.frac;
      fq_elems     = sending.elems;
      fq_cause     = sending.cause;
      fq_count     = sending.count;
      fq_emb_addr  = sending.emb_addr;
      fq_stat_addr = sending.stat_addr;
      fq_job_last  = sending.job_last;

      // items carry header-like fields that the sequencer must not take from them
      if (!sending_hdr) begin
        fq_key    = sending.items[sending.sent_items].key;
        fq_weight = sending.items[sending.sent_items].weight;
        fq_flag   = sending.items[sending.sent_items].flag;
        fq_bank   = fq_key[0];
        fq_table  = fq_key[6:1];
        fq_mode   = fq_key[8:7];
        fq_elems  = fq_key[18:9];
      end
    end
    hq_ready = ($urandom_range(99) < hq_percent);
    rt_ready = ($urandom_range(99) < rt_percent);
    abort    = do_abort;

    // contributions, picked out of order, sometimes two for the same slot
    hc_pick  = null;
    pc_pick  = null;
    candidates.delete();
    foreach (pending[index])
      if (pending[index].on_hc && pending[index].due <= cycle) candidates.push_back(index);
    if (candidates.size() != 0 && $urandom_range(3) != 0) begin
      hc_index = candidates[$urandom_range(candidates.size()-1)];
      hc_pick  = pending[hc_index];
    end
    candidates.delete();
    foreach (pending[index]) begin
      if (!pending[index].on_hc && pending[index].due <= cycle) begin
        if (hc_pick != null && pending[index].slot == hc_pick.slot) begin
          candidates.delete();
          candidates.push_back(index);
          break;
        end
        candidates.push_back(index);
      end
    end
    if (candidates.size() != 0 && $urandom_range(3) != 0) begin
      pc_index = candidates[$urandom_range(candidates.size()-1)];
      pc_pick  = pending[pc_index];
    end
    hc_valid = (hc_pick != null);
    pc_valid = (pc_pick != null);
    if (hc_pick != null) begin
      hc_slot  = hc_pick.slot;
      hc_gen   = hc_pick.gen;
      hc_cause = hc_pick.cause;
      hc_zero  = hc_pick.zero;
    end else begin
      hc_slot  = 6'($urandom);
      hc_gen   = 3'($urandom);
      hc_cause = 8'($urandom);
      hc_zero  = 1'($urandom);
    end
    if (pc_pick != null) begin
      pc_slot  = pc_pick.slot;
      pc_gen   = pc_pick.gen;
      pc_cause = pc_pick.cause;
    end else begin
      pc_slot  = 6'($urandom);
      pc_gen   = 3'($urandom);
      pc_cause = 8'($urandom);
    end

    // slot releases by the pool, in order and late
    free_valid = (releases.size() != 0 && releases[0].due <= cycle && $urandom_range(3) != 0);
    free_slot = free_valid ? releases[0].slot : int'($urandom_range(NUM_SLOTS - 1));
    rt_free_valid = free_valid;
    rt_free_slot = 6'(free_slot);
    #1;

    // ready of the fetcher channel
    if (fq_valid) begin
      checks++;
      expect_ready = !abort && (fq_hdr ? !busy[next_alloc] : hq_ready);
      if (fq_ready !== expect_ready) begin
        fail($sformatf(
             "fq_ready %b for %s, expected %b", fq_ready, fq_hdr ? "header" : "item", expect_ready
             ));
      end
      if (fq_hdr && !fq_ready && !abort) blocked_headers++;
    end

    // item stamping
    if (hq_valid !== (fq_valid && !fq_hdr && !abort)) fail("hq_valid does not follow the items");
    if (fq_valid && fq_ready && !fq_hdr) begin
      checks++;
      if (hq_slot !== 6'(sending.slot) || hq_gen !== gen || hq_bank !== sending.bank ||
          hq_table !== sending.table_index || hq_mode !== sending.mode ||
          hq_fmt !== sending.fmt || hq_frac !== sending.frac ||
          hq_key !== fq_key || hq_weight !== fq_weight || hq_flag !== fq_flag) begin
        fail($sformatf(
             "item stamped slot %0d gen %0d bank %0d table %0d mode %0d format %0d F %0d, expected %0d %0d %0d %0d %0d %0d %0d",
             hq_slot,
             hq_gen,
             hq_bank,
             hq_table,
             hq_mode,
             hq_fmt,
             hq_frac,
             sending.slot,
             gen,
             sending.bank,
             sending.table_index,
             sending.mode,
             sending.fmt,
             sending.frac
             ));
      end
    end

    // retirement
    if (rt_valid && !rt_ready) rt_stalls++;
    if (rt_valid && rt_ready) begin
      check_retire();
    end

    // MODEL UPDATE
    if (hc_pick != null) begin
      if (hc_pick.gen == gen && !abort) begin
        hc_pick.bag.delivered++;
        hc_pick.bag.cause_seen |= hc_pick.cause;
        hc_pick.bag.zero_seen |= hc_pick.zero;
      end else if (hc_pick.gen != gen) begin
        old_gen_sent++;
      end
    end
    if (pc_pick != null) begin
      if (pc_pick.gen == gen && !abort) begin
        pc_pick.bag.delivered++;
        pc_pick.bag.cause_seen |= pc_pick.cause;
      end else if (pc_pick.gen != gen) begin
        old_gen_sent++;
      end
    end
    if (hc_pick != null && pc_pick != null && hc_pick.slot == pc_pick.slot && hc_pick.gen == gen
        && pc_pick.gen == gen && !abort)
      same_slot_pairs++;
    if (hc_pick != null && pc_pick != null) begin
      pending.delete(hc_index > pc_index ? hc_index : pc_index);
      pending.delete(hc_index > pc_index ? pc_index : hc_index);
    end else if (hc_pick != null) begin
      pending.delete(hc_index);
    end else if (pc_pick != null) begin
      pending.delete(pc_index);
    end

    if (rt_valid && rt_ready) begin
      releases.push_back('{live[0].slot, cycle + $urandom_range(30)});
      if (live[0].cause != 0) bad_bags_retired++;
      if (live[0].zero_seen) zero_rows_retired++;
      void'(live.pop_front());
      bags_retired++;
    end
    if (free_valid) begin
      busy[releases[0].slot] = 1'b0;
      void'(releases.pop_front());
    end

    fq_taken = fq_valid && fq_ready;
    if (fq_taken) begin
      if (sending_hdr) begin
        sending.slot = next_alloc;
        sending.gen = gen;
        busy[next_alloc] = 1'b1;
        if (next_alloc == NUM_SLOTS - 1) wraps++;
        next_alloc = (next_alloc + 1) % NUM_SLOTS;
        live.push_back(sending);
        sending_hdr = 1'b0;
      end else begin
        contribution_c item_outcome;
        item_outcome = new();
        item_outcome.draw(sending, cycle);
        pending.push_back(item_outcome);
        sending.sent_items++;
      end
      if (!sending_hdr && sending.sent_items == int'(sending.count)) sending = null;
    end

    if (abort) begin
      if (live.size() != 0 || releases.size() != 0) aborts_with_work++;
      live.delete();
      releases.delete();
      foreach (busy[slot]) busy[slot] = 1'b0;
      next_alloc = 0;
      gen = gen + 3'd1;
      sending = null;
      aborts_done++;
    end

    cycle++;
    @(negedge clk);
  endtask

  // MAIN
  initial begin
    rst_n         = 1'b0;
    abort         = 1'b0;
    fq_valid      = 1'b0;
    fq_hdr        = 1'b0;
    fq_bank       = 1'b0;
    fq_table      = '0;
    fq_mode       = '0;
    fq_beats      = '0;
    fq_fmt        = '0;
    fq_frac       = '0;
    fq_elems      = '0;
    fq_cause      = '0;
    fq_count      = '0;
    fq_emb_addr   = '0;
    fq_stat_addr  = '0;
    fq_job_last   = 1'b0;
    fq_key        = '0;
    fq_weight     = '0;
    fq_flag       = 1'b0;
    hq_ready      = 1'b0;
    hc_valid      = 1'b0;
    hc_slot       = '0;
    hc_gen        = '0;
    hc_cause      = '0;
    hc_zero       = 1'b0;
    pc_valid      = 1'b0;
    pc_slot       = '0;
    pc_gen        = '0;
    pc_cause      = '0;
    rt_ready      = 1'b0;
    rt_free_valid = 1'b0;
    rt_free_slot  = '0;
    gen           = 3'd0;
    next_alloc    = 0;
    sending       = null;
    for (int index = 0; index < ABORTS; index++) begin
      abort_at[index] = (index + 1) * BAGS / (ABORTS + 1) + $urandom_range(50);
    end
    next_pattern();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // traffic with aborts part way, spread over the run
    while (bags_made < BAGS || sending != null) begin
      run_cycle(1'b1, aborts_done < ABORTS && bags_made >= abort_at[aborts_done] && $urandom_range(3
                ) == 0);
    end

    // drain with every port willing
    fq_percent = 100;
    for (int index = 0; index < DRAIN_CYCLES; index++) begin
      pattern_left = 2;
      hq_percent   = 100;
      rt_percent   = 80;
      run_cycle(1'b0, 1'b0);
    end

    $display("bags %0d made, %0d retired (%0d bad, %0d with a zero row), %0d checks", bags_made,
             bags_retired, bad_bags_retired, zero_rows_retired, checks);
    $display("same-slot pairs %0d, old-generation contributions %0d, blocked headers %0d",
             same_slot_pairs, old_gen_sent, blocked_headers);
    $display("aborts %0d (%0d with work), slot wraps %0d, retirement stalls %0d", aborts_done,
             aborts_with_work, wraps, rt_stalls);

    if (live.size() != 0 || pending.size() != 0 || releases.size() != 0) begin
      fail($sformatf(
           "%0d bags, %0d contributions and %0d releases left over",
           live.size(),
           pending.size(),
           releases.size()
           ));
    end
    if (!idle) fail("not idle at the end");
    if (aborts_done != ABORTS || aborts_with_work == 0 || old_gen_sent == 0) begin
      fail("aborts with old-generation contributions not reached");
    end
    if (same_slot_pairs == 0 || blocked_headers == 0 || wraps < 2 || bad_bags_retired == 0 ||
        zero_rows_retired == 0 || rt_stalls == 0) begin
      fail("a corner case was not reached");
    end
    if (bags_retired < BAGS / 2) fail($sformatf("only %0d bags retired", bags_retired));
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    $finish;
  end

endmodule
