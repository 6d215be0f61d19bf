// Unit testbench for the hash unit.
`include "vd_defines.vh"

module tb_hash #(
    parameter CACHE_KB  = 256,
    parameter ROW_PORTS = 2
);

  localparam ITEMS_PER_PHASE = 3000;
  localparam PHASES = 8;
  localparam DRAIN_CYCLES = 400;
  localparam WATCHDOG_CYCLES = PHASES * ITEMS_PER_PHASE * 20 + 20000;
  localparam WAY_BEATS = CACHE_KB * 4;

  reg                    clk;
  reg                    rst_n;
  reg                    abort;
  wire                   idle;

  reg                    tbl_wr_valid;
  reg                    tbl_wr_bank;
  reg  [  `VD_TBL_W-1:0] tbl_wr_index;
  reg  [   `VD_TD_W-1:0] tbl_wr_data;
  reg  [ `VD_ROW1_W-1:0] tbl_wr_row1;

  reg                    hq_valid;
  wire                   hq_ready;
  reg  [ `VD_SLOT_W-1:0] hq_slot;
  reg  [  `VD_GEN_W-1:0] hq_gen;
  reg                    hq_bank;
  reg  [  `VD_TBL_W-1:0] hq_table;
  reg  [ `VD_MODE_W-1:0] hq_mode;
  reg  [  `VD_FMT_W-1:0] hq_fmt;
  reg  [ `VD_FRAC_W-1:0] hq_frac;
  reg  [  `VD_KEY_W-1:0] hq_key;
  reg  [  `VD_WGT_W-1:0] hq_weight;
  reg  [`VD_IFLAG_W-1:0] hq_flag;

  wire                   rq_valid;
  reg                    rq_ready;
  wire [ `VD_SLOT_W-1:0] rq_slot;
  wire [  `VD_GEN_W-1:0] rq_gen;
  wire                   rq_bank;
  wire [  `VD_TBL_W-1:0] rq_table;
  wire [  `VD_ROW_W-1:0] rq_row;
  wire [ `VD_ADDR_W-1:0] rq_addr;
  wire                   rq_port;
  wire [`VD_BEATS_W-1:0] rq_beats;
  wire [  `VD_WGT_W-1:0] rq_weight;
  wire [ `VD_MODE_W-1:0] rq_mode;
  wire [  `VD_FMT_W-1:0] rq_fmt;
  wire [ `VD_FRAC_W-1:0] rq_frac;
  wire [  `VD_SET_W-1:0] rq_set;

  wire                   hc_valid;
  wire [ `VD_SLOT_W-1:0] hc_slot;
  wire [  `VD_GEN_W-1:0] hc_gen;
  wire [`VD_CAUSE_W-1:0] hc_cause;
  wire                   hc_zero;

  vd_hash #(
      .CACHE_KB (CACHE_KB),
      .ROW_PORTS(ROW_PORTS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort       (abort),
      .idle        (idle),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr_bank (tbl_wr_bank),
      .tbl_wr_index(tbl_wr_index),
      .tbl_wr_data (tbl_wr_data),
      .tbl_wr_row1 (tbl_wr_row1),
      .hq_valid    (hq_valid),
      .hq_ready    (hq_ready),
      .hq_slot     (hq_slot),
      .hq_gen      (hq_gen),
      .hq_bank     (hq_bank),
      .hq_table    (hq_table),
      .hq_mode     (hq_mode),
      .hq_fmt      (hq_fmt),
      .hq_frac     (hq_frac),
      .hq_key      (hq_key),
      .hq_weight   (hq_weight),
      .hq_flag     (hq_flag),
      .rq_valid    (rq_valid),
      .rq_ready    (rq_ready),
      .rq_slot     (rq_slot),
      .rq_gen      (rq_gen),
      .rq_bank     (rq_bank),
      .rq_table    (rq_table),
      .rq_row      (rq_row),
      .rq_addr     (rq_addr),
      .rq_port     (rq_port),
      .rq_beats    (rq_beats),
      .rq_weight   (rq_weight),
      .rq_mode     (rq_mode),
      .rq_fmt      (rq_fmt),
      .rq_frac     (rq_frac),
      .rq_set      (rq_set),
      .hc_valid    (hc_valid),
      .hc_slot     (hc_slot),
      .hc_gen      (hc_gen),
      .hc_cause    (hc_cause),
      .hc_zero     (hc_zero)
  );

  // TABLE RECORDS
  typedef struct {
    bit                   valid;
    bit [63:0]            base;
    bit [`VD_RCNT_W-1:0]  rows;
    bit [63:0]            seed;
    bit [`VD_BEATS_W-1:0] beats;
    bit                   hashed;
    bit [1:0]             policy;
    bit [3:0]             mask;
    bit [1:0]             place;
  } table_t;

  // Row counts worth covering: the extremes of the legal range and both sides of 2^31.
  function automatic bit [32:0] draw_rows();
    int choice;
    choice = $urandom_range(9);
    case (choice)
      0: return 33'd1;
      1: return 33'd2;
      2: return 33'h1_0000_0000;
      3: return 33'h0_FFFF_FFFF;
      4: return 33'h0_8000_0000;
      5: return 33'h0_7FFF_FFFF;
      6: return 33'($urandom_range(64, 1));
      7: return 33'($urandom_range(1_000_000, 1));
      default: return {1'b0, $urandom} + 33'd1;
    endcase
  endfunction

  function automatic table_t draw_table(int max_beats);
    table_t t;
    t.valid = ($urandom_range(19) != 0);
    t.base  = {$urandom, $urandom} & ~64'h3F;
    if ($urandom_range(9) == 0) t.base = ~64'h3F - 64'($urandom_range(4095)) * 64;
    t.rows   = draw_rows();
    t.seed   = {$urandom, $urandom};
    t.beats  = 4'($urandom_range(max_beats, 1));
    t.hashed = $urandom_range(2) == 0;
    t.policy = 2'($urandom_range(2));
    t.mask   = ($urandom_range(2) == 0) ? 4'd0 : 4'($urandom_range(15, 1));

    // A bad placement, or a port-1 placement in a one-port build, comes only with an invalid
    // record, as the command processor writes it.
    if (!t.valid) t.place = 2'($urandom);
    else if (ROW_PORTS > 1) t.place = 2'($urandom_range(2));
    else t.place = `VD_PLACE_PORT0;
    return t;
  endfunction

  // Port-1 offsets in 4 KB units: none, the top of the field and anything between. Loads take
  // the choices in turn, so each one is reached in every run.
  int loads;

  function automatic bit [`VD_ROW1_W-1:0] draw_offset();
    loads++;
    case (loads % 6)
      0: return '0;
      1: return '1;
      2: return '1 - `VD_ROW1_W'($urandom_range(255));
      3: return `VD_ROW1_W'($urandom_range(16, 1));
      default: return `VD_ROW1_W'($urandom);
    endcase
  endfunction

  // The fields the hash unit ignores are filled at random, so a wrong slice shows up.
  function automatic bit [`VD_TD_W-1:0] pack_table(table_t t);
    bit [`VD_TD_W-1:0] word;
    word = `VD_TD_W'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    word[`VD_TD_VALID] = t.valid;
    word[`VD_TD_BASE] = t.base;
    word[`VD_TD_ROWS] = t.rows;
    word[`VD_TD_SEED] = t.seed;
    word[`VD_TD_BEATS] = t.beats;
    word[`VD_TD_HASHED] = t.hashed;
    word[`VD_TD_POLICY] = t.policy;
    word[`VD_TD_MASK] = t.mask;
    word[`VD_TD_PLACE] = t.place;
    return word;
  endfunction

  // REFERENCE MODEL
  // Hash arithmetic in 64-bit and 128-bit math
  function automatic bit [63:0] splitmix(bit [63:0] key, bit [63:0] seed);
    bit [63:0] z;
    z = key ^ seed;
    z = z ^ (z >> 30);
    z = z * 64'hBF58476D1CE4E5B9;
    z = z ^ (z >> 27);
    z = z * 64'h94D049BB133111EB;
    z = z ^ (z >> 31);
    return z;
  endfunction

  function automatic bit [31:0] multiply_high(bit [63:0] z, bit [32:0] rows);
    bit [127:0] product;
    product = {64'd0, z} * {95'd0, rows};
    return product[95:64];
  endfunction

  function automatic bit [9:0] set_of(bit [5:0] table_index, bit [31:0] row, int sets);
    bit [63:0] h;
    bit [63:0] scaled;
    h = {26'd0, table_index, row} * 64'h9E3779B97F4A7C15;
    scaled = {32'd0, h[63:32]} * 64'(sets);
    return scaled[41:32];
  endfunction

  // Row placement as the interface specification states it: a whole table holds row r at
  // base + r * R * 64 on its port, a striped table holds it on port r[0] at
  // base + (r >> 1) * R * 64, and a read on port 1 adds row1_offset << 12, all modulo 2^64.
  function automatic void place_row(table_t t, bit [31:0] offset, bit [31:0] row, output bit port,
                                    output bit [63:0] addr);
    longint unsigned index;
    case (t.place)
      `VD_PLACE_PORT1: begin
        port  = 1'b1;
        index = row;
      end
      `VD_PLACE_STRIPED: begin
        port  = row % 2;
        index = row / 2;
      end
      default: begin
        port  = 1'b0;
        index = row;
      end
    endcase
    addr = t.base + index * t.beats * 64;
    if (port) addr = addr + longint'(offset) * 4096;
  endfunction

  typedef struct {
    bit [`VD_SLOT_W-1:0]  slot;
    bit [`VD_GEN_W-1:0]   gen;
    bit                   bank;
    bit [5:0]             table_index;
    bit [`VD_MODE_W-1:0]  mode;
    bit [`VD_FMT_W-1:0]   fmt;
    bit [`VD_FRAC_W-1:0]  frac;
    bit [`VD_WGT_W-1:0]   weight;
    bit [`VD_ROW_W-1:0]   row;
    bit [`VD_ADDR_W-1:0]  addr;
    bit                   port;
    bit [`VD_BEATS_W-1:0] beats;
    bit [`VD_SET_W-1:0]   set;
  } read_t;

  typedef struct {
    bit [`VD_SLOT_W-1:0]  slot;
    bit [`VD_GEN_W-1:0]   gen;
    bit [`VD_CAUSE_W-1:0] cause;
    bit                   zero;
  } outcome_t;

  typedef enum int {
    KIND_HASHED,
    KIND_DIRECT,
    KIND_CLAMP,
    KIND_ZERO,
    KIND_RANGE,
    KIND_FETCH,
    KIND_BAD_TABLE,
    KIND_ROWS_ONE,
    KIND_ROWS_MAX,
    KIND_ADDR_WRAP,
    KIND_SET_NONZERO,
    KIND_PORT1,
    KIND_PORT1_OFFSET_ZERO,
    KIND_PORT1_OFFSET_TOP,
    KIND_PORT1_WRAP,
    KIND_STRIPED_EVEN,
    KIND_STRIPED_ODD,
    KIND_STRIPED_HASHED,
    KIND_STRIPED_DIRECT,
    KIND_STRIPED_CLAMP_ODD_ROWS,
    KIND_STRIPED_CLAMP_EVEN_ROWS,
    KIND_STRIPED_ROWS_ONE,
    KIND_STRIPED_ROWS_TWO,
    KIND_STRIPED_ROWS_MAX,
    KIND_COUNT
  } kind_e;

  // kinds that only a two-port build reaches
  localparam kind_e KIND_FIRST_PORT = KIND_PORT1;

  table_t                    tables            [         2]                               [64];
  bit       [`VD_ROW1_W-1:0] row1_offset       [         2];
  int                        port_beats        [         9];  // port-1 reads by row beats
  int                        table_count       [         2];
  int                        line_beats        [         2];
  read_t                     reads             [         $];
  outcome_t                  outcomes          [         $];
  int                        kind_hits         [KIND_COUNT];

  int                        errors;
  int                        read_checks;
  int                        outcome_checks;
  int                        full_cycles;
  int                        stall_cycles;
  int                        aborts_with_work;
  int                        throughput_misses;
  bit       [ `VD_GEN_W-1:0] gen;

  function automatic int sets_of_bank(bit bank);
    if (line_beats[bank] == 0) return 0;
    return WAY_BEATS / line_beats[bank];
  endfunction

  // Expected results of one accepted item, pushed in acceptance order.
  function automatic void expect_item(bit bank, bit [5:0] table_index, bit [5:0] slot,
                                      bit [1:0] mode, bit [1:0] fmt, bit [4:0] frac, bit [63:0] key,
                                      bit [7:0] weight, bit flag);
    table_t   t;
    read_t    r;
    outcome_t o;
    bit       read;
    bit       clamp;
    t = tables[bank][table_index];
    clamp = 1'b0;
    o = '{slot, gen, 8'd0, 1'b0};
    read = 1'b0;
    if (!t.valid) begin
      o.cause[`VD_CAUSE_BAD_TABLE] = 1'b1;
      kind_hits[KIND_BAD_TABLE]++;
    end else if (flag) begin
      o.cause[`VD_CAUSE_FETCH] = 1'b1;
      kind_hits[KIND_FETCH]++;
    end else if (t.hashed) begin
      read  = 1'b1;
      r.row = multiply_high(splitmix(key, t.seed), t.rows);
      kind_hits[KIND_HASHED]++;
    end else if (key < {31'd0, t.rows}) begin
      read  = 1'b1;
      r.row = key[31:0];
      kind_hits[KIND_DIRECT]++;
    end else if (t.policy == `VD_POL_CLAMP) begin
      read  = 1'b1;
      clamp = 1'b1;
      r.row = 32'(t.rows - 33'd1);
      kind_hits[KIND_CLAMP]++;
    end else if (t.policy == `VD_POL_ZERO) begin
      o.zero = 1'b1;
      kind_hits[KIND_ZERO]++;
    end else begin
      o.cause[`VD_CAUSE_RANGE] = 1'b1;
      kind_hits[KIND_RANGE]++;
    end

    if (!read) begin
      outcomes.push_back(o);
      return;
    end
    r.slot = slot;
    r.gen = gen;
    r.bank = bank;
    r.table_index = table_index;
    r.mode = mode;
    r.fmt = fmt;
    r.frac = frac;
    r.weight = weight;
    r.beats = t.beats;
    place_row(t, row1_offset[bank], r.row, r.port, r.addr);
    r.set = set_of(table_index, r.row, sets_of_bank(bank));
    if (t.rows == 33'd1) kind_hits[KIND_ROWS_ONE]++;
    if (t.rows == 33'h1_0000_0000) kind_hits[KIND_ROWS_MAX]++;
    if (r.addr < t.base && !r.port) kind_hits[KIND_ADDR_WRAP]++;
    if (r.set != 0) kind_hits[KIND_SET_NONZERO]++;
    if (r.port) begin
      kind_hits[KIND_PORT1]++;
      port_beats[t.beats]++;
      if (row1_offset[bank] == 0) kind_hits[KIND_PORT1_OFFSET_ZERO]++;
      if (row1_offset[bank] >= ~`VD_ROW1_W'(255)) kind_hits[KIND_PORT1_OFFSET_TOP]++;
      if (r.addr < t.base) kind_hits[KIND_PORT1_WRAP]++;
    end
    if (t.place == `VD_PLACE_STRIPED) begin
      kind_hits[r.port?KIND_STRIPED_ODD : KIND_STRIPED_EVEN]++;
      kind_hits[t.hashed?KIND_STRIPED_HASHED : KIND_STRIPED_DIRECT]++;
      if (clamp) kind_hits[t.rows[0]?KIND_STRIPED_CLAMP_ODD_ROWS : KIND_STRIPED_CLAMP_EVEN_ROWS]++;
      if (t.rows == 33'd1) kind_hits[KIND_STRIPED_ROWS_ONE]++;
      if (t.rows == 33'd2) kind_hits[KIND_STRIPED_ROWS_TWO]++;
      if (t.rows == 33'h1_0000_0000) kind_hits[KIND_STRIPED_ROWS_MAX]++;
    end
    reads.push_back(r);
  endfunction

  // STIMULUS
  // Keys for direct tables cluster around the row count so every policy is taken.
  function automatic bit [63:0] draw_key(table_t t);
    int choice;
    choice = $urandom_range(7);
    case (choice)
      0: return {31'd0, t.rows} - 64'd1;
      1: return {31'd0, t.rows};
      2: return {31'd0, t.rows} + 64'd1;
      3: return 64'($urandom) % {31'd0, t.rows};
      4: return {$urandom, $urandom};
      5: return 64'h1_0000_0000 + 64'($urandom);
      6: return 64'($urandom_range(3));
      default: return 64'($urandom);
    endcase
  endfunction

  int hq_valid_percent;
  int rq_ready_percent;
  int phase_left;
  int pattern_age;
  bit throughput_phase;

  function automatic void next_pattern();
    int choice;
    throughput_phase = 1'b0;
    choice = $urandom_range(4);
    case (choice)
      0: begin
        hq_valid_percent = 100;
        rq_ready_percent = 100;
        throughput_phase = 1'b1;
      end
      1: begin
        hq_valid_percent = 90;
        rq_ready_percent = 0;
      end
      2: begin
        hq_valid_percent = 30;
        rq_ready_percent = 100;
      end
      default: begin
        hq_valid_percent = 70;
        rq_ready_percent = 50;
      end
    endcase
    phase_left  = $urandom_range(300, 40);
    pattern_age = 0;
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
  task automatic check_read();
    read_t r;
    read_checks++;
    if (reads.size() == 0) begin
      $error("read for slot %0d with none expected", rq_slot);
      errors++;
      return;
    end
    r = reads.pop_front();
    if (rq_slot !== r.slot || rq_gen !== r.gen || rq_bank !== r.bank ||
        rq_table !== r.table_index || rq_mode !== r.mode || rq_weight !== r.weight) begin
      $error("read item fields %0d/%0d/%0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d/%0d/%0d", rq_slot,
             rq_gen, rq_bank, rq_table, rq_mode, rq_weight, r.slot, r.gen, r.bank, r.table_index,
             r.mode, r.weight);
      errors++;
    end
    if (rq_fmt !== r.fmt || rq_frac !== r.frac) begin
      $error("read format %0d F %0d, expected %0d %0d", rq_fmt, rq_frac, r.fmt, r.frac);
      errors++;
    end
    if (rq_row !== r.row || rq_addr !== r.addr || rq_port !== r.port || rq_beats !== r.beats) begin
      $error("read row %h port %b addr %h beats %0d, expected row %h port %b addr %h beats %0d",
             rq_row, rq_port, rq_addr, rq_beats, r.row, r.port, r.addr, r.beats);
      errors++;
    end
    if (rq_set !== r.set) begin
      $error("read set %0d, expected %0d (row %h table %0d)", rq_set, r.set, r.row, r.table_index);
      errors++;
    end
  endtask

  task automatic check_outcome();
    outcome_t o;
    outcome_checks++;
    if (outcomes.size() == 0) begin
      $error("outcome for slot %0d with none expected", hc_slot);
      errors++;
      return;
    end
    o = outcomes.pop_front();
    if (hc_slot !== o.slot || hc_gen !== o.gen || hc_cause !== o.cause || hc_zero !== o.zero) begin
      $error("outcome %0d/%0d cause %h zero %b, expected %0d/%0d cause %h zero %b", hc_slot,
             hc_gen, hc_cause, hc_zero, o.slot, o.gen, o.cause, o.zero);
      errors++;
    end
  endtask

  // TABLE LOADS
  // A load writes records 0 to count-1 of one bank, one per cycle, and the model keeps the
  // line length of the cache-enabled valid tables. Loads differ in their longest rows, so a
  // line length left over from the previous load shows up in the sets.
  // A sweep load holds valid tables of every R, the first eight on port 1 and the rest striped.
  task automatic load_bank(bit bank, int count, bit sweep = 1'b0);
    int longest;
    int max_beats;
    longest = 0;
    max_beats = $urandom_range(8, 1);
    row1_offset[bank] = draw_offset();
    for (int index = 0; index < count; index++) begin
      tables[bank][index] = draw_table(max_beats);
      if (sweep) begin
        tables[bank][index].valid = 1'b1;
        tables[bank][index].beats = 4'(index % 8 + 1);
        tables[bank][index].place = (index < 8) ? `VD_PLACE_PORT1 : `VD_PLACE_STRIPED;
      end
      if (tables[bank][index].valid && tables[bank][index].mask != 0 &&
          int'(tables[bank][index].beats) > longest)
        longest = int'(tables[bank][index].beats);
      tbl_wr_valid = 1'b1;
      tbl_wr_bank  = bank;
      tbl_wr_index = 6'(index);
      tbl_wr_data  = pack_table(tables[bank][index]);
      tbl_wr_row1  = row1_offset[bank];
      @(negedge clk);
    end
    tbl_wr_valid = 1'b0;
    table_count[bank] = count;
    line_beats[bank] = longest;
  endtask

  // ONE CYCLE OF ITEMS
  int items_accepted;

  task automatic run_cycle(bit bank, bit allow_abort, output bit aborted);
    bit                 valid;
    bit [          5:0] table_index;
    bit [`VD_KEY_W-1:0] key;

    aborted = 1'b0;
    if (phase_left == 0) next_pattern();
    phase_left--;
    pattern_age++;

    // outputs of this cycle
    if (rq_valid && !hq_ready) full_cycles++;
    if (rq_valid && !rq_ready) stall_cycles++;

    valid       = ($urandom_range(99) < hq_valid_percent);
    table_index = 6'($urandom_range(table_count[bank] - 1));
    key         = draw_key(tables[bank][table_index]);
    hq_valid    = valid;
    hq_slot     = 6'($urandom);
    hq_gen      = gen;
    hq_bank     = bank;
    hq_table    = table_index;
    hq_mode     = 2'($urandom);
    hq_fmt      = 2'($urandom);
    hq_frac     = 5'($urandom);
    hq_key      = key;
    hq_weight   = 8'($urandom);
    hq_flag     = ($urandom_range(29) == 0);
    rq_ready    = ($urandom_range(99) < rq_ready_percent);
    abort       = allow_abort && ($urandom_range(999) == 0);
    #1;

    // one cycle lets a full FIFO hand back its first credit
    if (throughput_phase && pattern_age > 2 && !hq_ready) throughput_misses++;
    if (rq_valid && rq_ready) check_read();
    if (hc_valid) check_outcome();
    if (valid && hq_ready) begin
      items_accepted++;
      expect_item(bank, table_index, hq_slot, hq_mode, hq_fmt, hq_frac, key, hq_weight, hq_flag);
    end

    if (abort) begin
      if (reads.size() != 0 || outcomes.size() != 0 || !idle) aborts_with_work++;
      reads.delete();
      outcomes.delete();
      gen = gen + 3'd1;
      aborted = 1'b1;
    end
    @(negedge clk);
    abort = 1'b0;
    if (aborted && !idle) begin
      $error("not idle in the cycle after an abort");
      errors++;
    end
  endtask

  // Runs until both queues are empty and the unit reports idle.
  task automatic drain();
    hq_valid = 1'b0;
    for (int cycle = 0; cycle < DRAIN_CYCLES; cycle++) begin
      rq_ready = ($urandom_range(3) != 0);
      #1;
      if (rq_valid && rq_ready) check_read();
      if (hc_valid) check_outcome();
      @(negedge clk);
    end
    if (reads.size() != 0 || outcomes.size() != 0) begin
      $error("%0d reads and %0d outcomes never came out", reads.size(), outcomes.size());
      errors++;
    end
    if (!idle || rq_valid || hc_valid) begin
      $error("not idle after draining");
      errors++;
    end
  endtask

  // MAIN
  initial begin
    bit    aborted;
    bit    bank;
    bit    reloaded;
    kind_e kind_name;

    rst_n        = 1'b0;
    abort        = 1'b0;
    tbl_wr_valid = 1'b0;
    tbl_wr_bank  = 1'b0;
    tbl_wr_index = '0;
    tbl_wr_data  = '0;
    tbl_wr_row1  = '0;
    hq_valid     = 1'b0;
    hq_slot      = '0;
    hq_gen       = '0;
    hq_bank      = 1'b0;
    hq_table     = '0;
    hq_mode      = '0;
    hq_fmt       = '0;
    hq_frac      = '0;
    hq_key       = '0;
    hq_weight    = '0;
    hq_flag      = 1'b0;
    rq_ready     = 1'b0;
    gen          = 3'd0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (!idle) begin
      $error("not idle after reset");
      errors++;
    end

    // Bank 1 is reloaded while bank 0 items flow, as the command processor may do.
    load_bank(1'b0, $urandom_range(64, 1));
    load_bank(1'b1, $urandom_range(64, 1));
    bank = 1'b0;
    for (int phase = 0; phase < PHASES; phase++) begin
      next_pattern();
      items_accepted = 0;
      reloaded = 1'b0;
      while (items_accepted < ITEMS_PER_PHASE) begin
        if (!reloaded && items_accepted >= ITEMS_PER_PHASE / 2) begin
          reloaded = 1'b1;
          fork
            load_bank(!bank, (phase == 1) ? 1 : $urandom_range(64, 1));
          join_none
        end
        run_cycle(bank, phase >= 2, aborted);
      end
      wait fork;
      if (phase % 3 == 2) drain();
      bank = !bank;
    end
    drain();

    // every R on port 1 and striped
    if (ROW_PORTS > 1) begin
      load_bank(bank, 16, 1'b1);
      next_pattern();
      items_accepted = 0;
      while (items_accepted < ITEMS_PER_PHASE / 2) run_cycle(bank, 1'b0, aborted);
      drain();
    end

    $display("reads %0d, outcomes %0d, full %0d, stalled %0d, aborts with work %0d", read_checks,
             outcome_checks, full_cycles, stall_cycles, aborts_with_work);
    for (int kind = 0; kind < KIND_COUNT; kind++) begin
      kind_name = kind_e'(kind);
      $display("  %s: %0d", kind_name.name(), kind_hits[kind]);

      // with no cache every set is zero, and a one-port build reads nothing on port 1
      if (kind_hits[kind] == 0 && !(kind == KIND_SET_NONZERO && CACHE_KB == 0) &&
          !(kind >= KIND_FIRST_PORT && ROW_PORTS == 1)) begin
        $error("case %s never reached", kind_name.name());
        errors++;
      end
      if (kind_hits[kind] != 0 && kind >= KIND_FIRST_PORT && ROW_PORTS == 1) begin
        $error("case %s reached in a one-port build", kind_name.name());
        errors++;
      end
    end
    for (int beats = 1; beats <= 8; beats++) begin
      $display("  port-1 reads of %0d-beat rows: %0d", beats, port_beats[beats]);
      if (ROW_PORTS > 1 && port_beats[beats] == 0) begin
        $error("no port-1 read of %0d-beat rows", beats);
        errors++;
      end
    end
    if (CACHE_KB == 0 && kind_hits[KIND_SET_NONZERO] != 0) begin
      $error("nonzero set without a cache");
      errors++;
    end
    if (full_cycles == 0 || aborts_with_work == 0) begin
      $error("full FIFO or abort with work in flight not reached");
      errors++;
    end
    if (throughput_misses != 0) begin
      $error("hq_ready low %0d times with the read port always ready", throughput_misses);
      errors++;
    end
    if (read_checks == 0 || outcome_checks == 0) begin
      $error("no read or no outcome checked");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
