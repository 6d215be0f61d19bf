// Unit testbench for the pooling unit.
`include "vd_defines.vh"

module tb_pool #(
    parameter int NUM_SLOTS = 64
);

  localparam int LANES = 64;
  localparam int MAX_ACTIVE = (NUM_SLOTS < 24) ? NUM_SLOTS : 24;
  localparam int TOTAL_BAGS = 1500;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int STALL_LIMIT = 3000;

  // DUT SIGNALS
  logic                     clk;
  logic                     rst_n;
  logic                     abort;
  wire                      idle;
  logic [    `VD_GEN_W-1:0] cur_gen;
  logic                     pb_valid;
  wire                      pb_ready;
  logic [   `VD_SLOT_W-1:0] pb_slot;
  logic [    `VD_GEN_W-1:0] pb_gen;
  logic [   `VD_BEAT_W-1:0] pb_beat;
  logic [`VD_ROWDATA_W-1:0] pb_data;
  logic [    `VD_WGT_W-1:0] pb_weight;
  logic [   `VD_MODE_W-1:0] pb_mode;
  logic [  `VD_CAUSE_W-1:0] pb_cause;
  logic                     pb_last;
  logic [    `VD_FMT_W-1:0] pb_fmt;
  logic [   `VD_FRAC_W-1:0] pb_frac;
  logic [   `VD_QHDR_W-1:0] pb_qhdr;
  wire                      pc_valid;
  wire  [   `VD_SLOT_W-1:0] pc_slot;
  wire  [    `VD_GEN_W-1:0] pc_gen;
  wire  [  `VD_CAUSE_W-1:0] pc_cause;
  wire  [  `VD_CLAMP_W-1:0] evt_dq_clamp;
  logic                     rt_valid;
  wire                      rt_ready;
  logic [   `VD_SLOT_W-1:0] rt_slot;
  logic                     rt_bank;
  logic [    `VD_TBL_W-1:0] rt_table;
  logic [   `VD_MODE_W-1:0] rt_mode;
  logic [  `VD_BEATS_W-1:0] rt_beats;
  logic [    `VD_FMT_W-1:0] rt_fmt;
  logic [  `VD_ELEMS_W-1:0] rt_elems;
  logic [  `VD_CAUSE_W-1:0] rt_cause;
  logic [    `VD_LEN_W-1:0] rt_count;
  logic                     rt_zero_seen;
  logic [   `VD_ADDR_W-1:0] rt_emb_addr;
  logic [   `VD_ADDR_W-1:0] rt_stat_addr;
  logic                     rt_job_last;
  wire                      rt_free_valid;
  wire  [   `VD_SLOT_W-1:0] rt_free_slot;
  wire                      ro_valid;
  logic                     ro_ready;
  wire  [    `VD_ACC_W-1:0] ro_data;
  wire  [   `VD_BEAT_W-1:0] ro_beat;
  wire                      ro_last;
  wire                      ro_bank;
  wire  [    `VD_TBL_W-1:0] ro_table;
  wire  [   `VD_MODE_W-1:0] ro_mode;
  wire  [  `VD_BEATS_W-1:0] ro_beats;
  wire  [  `VD_CAUSE_W-1:0] ro_cause;
  wire  [    `VD_LEN_W-1:0] ro_count;
  wire  [              9:0] ro_recip_addr;
  wire  [   `VD_ADDR_W-1:0] ro_emb_addr;
  wire  [   `VD_ADDR_W-1:0] ro_stat_addr;
  wire                      ro_job_last;

  vd_pool #(
      .NUM_SLOTS(NUM_SLOTS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .idle         (idle),
      .cur_gen      (cur_gen),
      .pb_valid     (pb_valid),
      .pb_ready     (pb_ready),
      .pb_slot      (pb_slot),
      .pb_gen       (pb_gen),
      .pb_beat      (pb_beat),
      .pb_data      (pb_data),
      .pb_weight    (pb_weight),
      .pb_mode      (pb_mode),
      .pb_cause     (pb_cause),
      .pb_last      (pb_last),
      .pb_fmt       (pb_fmt),
      .pb_frac      (pb_frac),
      .pb_qhdr      (pb_qhdr),
      .pc_valid     (pc_valid),
      .pc_slot      (pc_slot),
      .pc_gen       (pc_gen),
      .pc_cause     (pc_cause),
      .evt_dq_clamp (evt_dq_clamp),
      .rt_valid     (rt_valid),
      .rt_ready     (rt_ready),
      .rt_slot      (rt_slot),
      .rt_bank      (rt_bank),
      .rt_table     (rt_table),
      .rt_mode      (rt_mode),
      .rt_beats     (rt_beats),
      .rt_fmt       (rt_fmt),
      .rt_elems     (rt_elems),
      .rt_cause     (rt_cause),
      .rt_count     (rt_count),
      .rt_zero_seen (rt_zero_seen),
      .rt_emb_addr  (rt_emb_addr),
      .rt_stat_addr (rt_stat_addr),
      .rt_job_last  (rt_job_last),
      .rt_free_valid(rt_free_valid),
      .rt_free_slot (rt_free_slot),
      .ro_valid     (ro_valid),
      .ro_ready     (ro_ready),
      .ro_data      (ro_data),
      .ro_beat      (ro_beat),
      .ro_last      (ro_last),
      .ro_bank      (ro_bank),
      .ro_table     (ro_table),
      .ro_mode      (ro_mode),
      .ro_beats     (ro_beats),
      .ro_cause     (ro_cause),
      .ro_count     (ro_count),
      .ro_recip_addr(ro_recip_addr),
      .ro_emb_addr  (ro_emb_addr),
      .ro_stat_addr (ro_stat_addr),
      .ro_job_last  (ro_job_last)
  );

  // DEQUANTIZATION MODEL
  // Terms of one pass as the row-format rules give them, in plain integer arithmetic.
  localparam longint TERM_MAX = (64'sd1 <<< 21) - 1;
  localparam longint TERM_MIN = -(64'sd1 <<< 21);
  localparam longint FIXED_MAX = (64'sd1 <<< 31) - 1;

  int fixed_largest;  // normal values shifted by 20, the most that never saturates
  int fixed_smallest_saturated;  // shifted by 21

  function automatic bit fp16_finite(bit [15:0] half);
    return half[14:10] != 5'd31;
  endfunction

  function automatic longint fixed_point(bit [15:0] half, int frac);
    longint significand;
    longint magnitude;
    int exponent;
    int shift;
    if (half[14:10] == 0) begin
      significand = half[9:0];
      exponent = -24;
    end else begin
      significand = half[9:0] + 1024;
      exponent = int'(half[14:10]) - 25;
    end
    shift = exponent + frac + `VD_DQ_GUARD;
    if (shift >= 0) magnitude = significand << shift;
    else magnitude = (significand + (64'sd1 << (-shift - 1))) >> (-shift);
    if (half[14:10] != 0 && half[14:10] != 31) begin
      if (shift == 20) fixed_largest++;
      if (shift == 21) fixed_smallest_saturated++;
    end
    if (magnitude > FIXED_MAX) magnitude = FIXED_MAX;
    return half[15] ? -magnitude : magnitude;
  endfunction

  function automatic longint rdiv8(longint value);
    return (value + 128 - ((value < 0) ? 1 : 0)) >>> 8;
  endfunction

  function automatic longint clamp22(longint value);
    if (value > TERM_MAX) return TERM_MAX;
    if (value < TERM_MIN) return TERM_MIN;
    return value;
  endfunction

  // corner counters of the terms
  int ties_up;  // q * S + B at +0.5 of a step, rounded up
  int ties_down;  // at -0.5 of a step, rounded down
  int at_max;  // rounded value exactly 2^21 - 1
  int past_max;  // exactly 2^21
  int at_min;  // exactly -2^21
  int past_min;  // exactly -2^21 - 1
  int weighted_clamps;
  int header_lanes;

  typedef struct {
    longint term[LANES];
    bit clamped[LANES];
  } pass_t;

  function automatic pass_t dequantize(bit [`VD_FMT_W-1:0] fmt, int frac, bit [31:0] header,
                                       logic [511:0] data, int word, bit [`VD_MODE_W-1:0] mode,
                                       logic [7:0] weight);
    pass_t pass;
    bit nibble;
    bit rowwise;
    int beat;
    longint scale;
    longint bias;
    nibble = fmt[`VD_FMT_NIBBLE];
    rowwise = fmt[`VD_FMT_ROWWISE];
    beat = nibble ? word / 2 : word;
    scale = fixed_point(header[15:0], frac);
    bias = fixed_point(header[31:16], frac);
    for (int lane = 0; lane < LANES; lane++) begin
      longint element;
      longint value;
      longint rounded;
      bit header_lane;
      if (nibble) begin
        int position;
        position = 64 * (word % 2) + lane;
        element = $signed(data[position*4+:4]);
        header_lane = rowwise && beat == 0 && position < 8;
      end else begin
        element = $signed(data[lane*8+:8]);
        header_lane = rowwise && beat == 0 && lane < 4;
      end
      pass.clamped[lane] = 1'b0;
      if (!rowwise) begin
        value = (mode == `VD_MODE_WSUM) ? element * longint'($signed(weight)) : element;
      end else if (header_lane) begin
        value = 0;
        header_lanes++;
      end else begin
        value = element * scale + bias;
        if (value % 256 == 128) ties_up++;
        if (value % 256 == -128) ties_down++;
        rounded = rdiv8(value);
        if (rounded == TERM_MAX) at_max++;
        if (rounded == TERM_MAX + 1) past_max++;
        if (rounded == TERM_MIN) at_min++;
        if (rounded == TERM_MIN - 1) past_min++;
        value = clamp22(rounded);
        pass.clamped[lane] = value != rounded;
        if (mode == `VD_MODE_WSUM) begin
          rounded = value * longint'($signed(weight));
          value   = clamp22(rounded);
          if (value != rounded) begin
            pass.clamped[lane] = 1'b1;
            weighted_clamps++;
          end
        end
      end
      pass.term[lane] = value;
    end
    return pass;
  endfunction

  // BAG MODEL
  class bag_model;
    int slot;
    int serial;
    bit [`VD_MODE_W-1:0] mode;
    bit [`VD_FMT_W-1:0] fmt;
    int frac;
    int beats;  // row beats
    int words;  // accumulator words, Rf
    int shift;  // header positions, h
    int elems;  // Df
    int length;  // contributions expected
    int issued;  // contributions handed out
    int done;  // contributions counted
    bit zero_seen;
    bit [`VD_CAUSE_W-1:0] cause;
    bit bank;
    bit [5:0] table_index;
    bit [`VD_ADDR_W-1:0] emb_addr;
    bit [`VD_ADDR_W-1:0] stat_addr;
    bit job_last;
    longint acc[8][LANES];
    bit written[8];

    function new(int slot_index, int serial_number);
      slot   = slot_index;
      serial = serial_number;
      mode   = 2'($urandom_range(3));
      fmt    = 2'($urandom_range(3));
      case ($urandom_range(
          3
      ))
        0: frac = 0;
        1: frac = 21;
        2: frac = 14;
        default: frac = $urandom_range(`VD_MAX_FRAC);
      endcase
      beats = fmt[`VD_FMT_NIBBLE] ? $urandom_range(`VD_MAX_INT4_BEATS, 1) : $urandom_range(8, 1);
      words = fmt[`VD_FMT_NIBBLE] ? 2 * beats : beats;
      shift = fmt[`VD_FMT_ROWWISE] ? (fmt[`VD_FMT_NIBBLE] ? 8 : 4) : 0;
      case ($urandom_range(
          3
      ))
        0: elems = $urandom_range(words * 64 - shift, 1);
        1: elems = (words - 1) * 64 + $urandom_range(64 - shift, 1);
        default: elems = words * 64 - shift;
      endcase
      case ($urandom_range(
          9
      ))
        0: length = 0;
        1: length = $urandom_range(40, 10);
        default: length = $urandom_range(6, 1);
      endcase
      bank = 1'($urandom);
      table_index = 6'($urandom);
      emb_addr = {$urandom, $urandom};
      stat_addr = {$urandom, $urandom};
      job_last = ($urandom_range(9) == 0);
    endfunction

    // One pass into its word, as the pooling rule of the mode says.
    function void pool_pass(int word, pass_t pass);
      for (int lane = 0; lane < LANES; lane++) begin
        if (!written[word]) acc[word][lane] = pass.term[lane];
        else if (mode == `VD_MODE_MAX)
          acc[word][lane] = (pass.term[lane] > acc[word][lane]) ? pass.term[lane] : acc[word][lane];
        else acc[word][lane] += pass.term[lane];
      end
      written[word] = 1'b1;
    endfunction

    // Value at a position of the row, with the unwritten-word and zero-row rules.
    function longint position_value(int position);
      int word;
      longint value;
      word = position / LANES;
      if (word >= words || !written[word]) return 0;
      value = acc[word][position%LANES];
      if (mode == `VD_MODE_MAX && zero_seen && value < 0) value = 0;
      return value;
    endfunction

    // Output word k holds elements 64k to 64k+63, element e at position e + h.
    function logic [`VD_ACC_W-1:0] word(int index);
      logic [`VD_ACC_W-1:0] value;
      value = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        int element;
        element = index * LANES + lane;
        if (element < elems) value[lane*32+:32] = 32'(position_value(element + shift));
      end
      return value;
    endfunction
  endclass

  // PENDING RECORDS
  typedef struct {
    int slot;
    bit [`VD_GEN_W-1:0] gen;
    int beat;
    logic [`VD_ROWDATA_W-1:0] data;
    logic [`VD_WGT_W-1:0] weight;
    bit [`VD_MODE_W-1:0] mode;
    bit [`VD_CAUSE_W-1:0] cause;
    bit last;
    bit stale;
    bit [`VD_FMT_W-1:0] fmt;
    int frac;
    bit [31:0] header;
  } record_t;

  typedef struct {
    logic [`VD_ACC_W-1:0] data;
    int beat;
    bit last;
    bag_model bag;
  } word_t;

  typedef struct {
    int slot;
    bit [`VD_GEN_W-1:0] gen;
    bit [`VD_CAUSE_W-1:0] cause;
  } count_t;

  bag_model slots[NUM_SLOTS];
  bag_model age_order[$];  // allocated bags, oldest first
  int free_slots[$];
  record_t records[$];
  word_t expected_words[$];
  count_t expected_counts[$];
  bag_model reading[$];  // retired bags not yet freed

  int errors;
  int checks;
  int bags_allocated;
  int bags_retired;
  int words_checked;
  int counts_checked;
  int same_word_pairs[4];  // consecutive records to one word at distance 1 to 3
  int pb_full_cycles;
  int ro_stall_cycles;
  int stale_sent;
  int aborts;
  int zero_rule_lanes;
  int unwritten_words;
  int flagged_sent;
  int cycle_count;
  int last_progress;
  int pb_percent;
  int ro_percent;
  int abort_percent_x10;
  bit stop_new_bags;
  int recent_addr[3];
  longint clamps_expected;  // clamped terms of passes accepted since the last abort
  longint clamps_seen;
  int qparam_records;
  int realigned[4][9];  // retired bags by format and Rf
  int masked_bags;  // bags with Df below their capacity
  int int4_records;
  int scale_classes[8];  // headers taken, by class of the scale
  int bias_classes[8];
  int clamp_checks;
  int format_modes[4][4];  // data records by format and mode

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (rst_n && (cycle_count - last_progress) > STALL_LIMIT)
      $fatal(1, "no progress for %0d cycles, %0d bags allocated", STALL_LIMIT, age_order.size());
  end

  // ROW HEADERS
  // Classes of FP16 values: 0 zero of either sign, 1 negative, 2 subnormal, 3 largest finite,
  // 4 NaN, 5 infinity, 6 negative infinity, 7 ordinary positive.
  function automatic int half_class(bit [15:0] half);
    if (half[14:0] == 0) return 0;
    if (half[14:10] == 31) return (half[9:0] != 0) ? 4 : (half[15] ? 6 : 5);
    if (half[14:0] == 15'h7bff) return 3;
    if (half[14:10] == 0) return 2;
    return half[15] ? 1 : 7;
  endfunction

  // Mostly values whose fixed point lands between 2^-2 and 2^10 of the term's scale.
  function automatic bit [15:0] random_half(int frac);
    bit [15:0] half;
    int exponent;
    half[9:0] = 10'($urandom);
    half[15]  = ($urandom_range(3) == 0);
    // now and then next to the saturation of the fixed point
    if ($urandom_range(7) == 0) exponent = 37 - frac + $urandom_range(1);
    else exponent = 17 - frac + $urandom_range(10, 0) - 2;
    if (exponent < 1) exponent = 1;
    if (exponent > 30) exponent = 30;
    half[14:10] = 5'(exponent);
    case ($urandom_range(
        23
    ))
      0: half = ($urandom_range(1) == 0) ? 16'h0000 : 16'h8000;
      1: half = {1'b0, 5'd0, 10'($urandom_range(1023, 1))};
      2: half = {1'($urandom), 15'h7bff};
      3: half = {1'($urandom), 5'd31, 10'($urandom_range(1023, 1))};
      4: half = 16'h7c00;
      5: half = 16'hfc00;
      default: ;
    endcase
    return half;
  endfunction

  function automatic bit [31:0] random_header(int frac);
    // the rounding ties of both signs, with S = 256 and B = +-128
    if (frac == 0 && $urandom_range(3) == 0)
      return ($urandom_range(1) == 0) ? 32'h3800_3c00 : 32'hb800_3c00;
    // S = 2^29 and B of 0 or +-256, so elements of +-1 land on both limits and one past them
    if (frac == 21 && $urandom_range(2) == 0) begin
      case ($urandom_range(
          2
      ))
        0: return 32'h0000_3c00;
        1: return 32'h0008_3c00;
        default: return 32'h8008_3c00;
      endcase
    end
    return {random_half(frac), random_half(frac)};
  endfunction

  function automatic bit [7:0] random_byte(bit nibble);
    if (nibble) begin
      bit [3:0] low;
      bit [3:0] high;
      case ($urandom_range(
          5
      ))
        0: low = 4'h8;
        1: low = 4'h7;
        2: low = 4'h1;
        3: low = 4'hf;
        default: low = 4'($urandom);
      endcase
      case ($urandom_range(
          5
      ))
        0: high = 4'h8;
        1: high = 4'h7;
        2: high = 4'h1;
        3: high = 4'hf;
        default: high = 4'($urandom);
      endcase
      return {high, low};
    end
    case ($urandom_range(
        7
    ))
      0: return 8'h80;
      1: return 8'h7f;
      2: return 8'h01;
      3: return 8'hff;
      4: return 8'h02;
      default: return 8'($urandom);
    endcase
  endfunction

  // RECORD GENERATION
  // A row read fans out to one or more bags of the same table class. A bag may appear several
  // times, which sends back-to-back beats to one word.
  function automatic void make_row();
    bag_model candidates[$];
    bag_model nodes[$];
    logic [`VD_ROWDATA_W-1:0] row_data[8];
    logic [7:0] weights[$];
    bag_model first;
    int fanout;
    bit flagged;
    bit [`VD_CAUSE_W-1:0] flag_cause;
    bit [31:0] header;
    foreach (age_order[i])
    if (age_order[i].issued < age_order[i].length) candidates.push_back(age_order[i]);
    if (candidates.size() == 0) return;
    first = candidates[$urandom_range(candidates.size()-1)];

    // outcomes without a read are counted by the sequencer alone
    if ($urandom_range(11) == 0) begin
      first.issued++;
      first.done++;
      first.zero_seen = 1'b1;
      last_progress   = cycle_count;
      return;
    end

    fanout = ($urandom_range(3) == 0) ? $urandom_range(6, 2) : 1;
    for (int node = 0; node < fanout; node++) begin
      bag_model pick;
      pick = (node == 0 || $urandom_range(2) == 0) ? first :
          candidates[$urandom_range(candidates.size()-1)];
      if (pick.beats != first.beats || pick.fmt != first.fmt || pick.frac != first.frac ||
          pick.issued >= pick.length)
        continue;
      pick.issued++;
      nodes.push_back(pick);
      weights.push_back(8'($urandom));
    end

    flagged = ($urandom_range(19) == 0);
    flag_cause = ($urandom_range(1) == 0) ?
        (8'd1 << `VD_CAUSE_ROW_ERR) : (8'd1 << `VD_CAUSE_ROW_TIMEOUT);
    for (int beat = 0; beat < first.beats; beat++) begin
      for (int index = 0; index < 64; index++) begin
        row_data[beat][index*8+:8] = random_byte(first.fmt[`VD_FMT_NIBBLE]);
      end
    end
    // the header is ignored by the formats without one, exponent 31 included
    header = first.fmt[`VD_FMT_ROWWISE] ? random_header(first.frac) : $urandom;
    if (first.fmt[`VD_FMT_ROWWISE]) row_data[0][31:0] = header;

    if (flagged) begin
      foreach (nodes[n]) begin
        record_t record;
        record.slot = nodes[n].slot;
        record.gen = cur_gen;
        record.beat = $urandom_range(first.beats - 1);
        record.data = row_data[0];
        record.weight = weights[n];
        record.mode = nodes[n].mode;
        record.cause = flag_cause;
        record.last = 1'b1;
        record.stale = 1'b0;
        record.fmt = first.fmt;
        record.frac = first.frac;
        record.header = header;
        records.push_back(record);
        flagged_sent++;
      end
    end else begin
      for (int beat = 0; beat < first.beats; beat++) begin
        foreach (nodes[n]) begin
          record_t record;
          record.slot = nodes[n].slot;
          record.gen = cur_gen;
          record.beat = beat;
          record.data = row_data[beat];
          record.weight = weights[n];
          record.mode = nodes[n].mode;
          record.cause = 8'h00;
          record.last = (beat == first.beats - 1);
          record.stale = 1'b0;
          record.fmt = first.fmt;
          record.frac = first.frac;
          record.header = header;
          records.push_back(record);
        end
      end
    end

    // a beat of an older generation that must be dropped
    if ($urandom_range(15) == 0) begin
      record_t record;
      record.slot = first.slot;
      record.gen = cur_gen + 3'($urandom_range(7, 1));
      record.beat = $urandom_range(first.beats - 1);
      record.data = {16{32'h7f7f_7f7f}};
      record.weight = 8'h7f;
      record.mode = `VD_MODE_SUM;
      record.cause = 8'h00;
      record.last = 1'b1;
      record.stale = 1'b1;
      record.fmt = first.fmt;
      record.frac = first.frac;
      record.header = 32'h7c00_7c00;
      records.insert($urandom_range(records.size()), record);
      stale_sent++;
    end
  endfunction

  function automatic void allocate_bag();
    bag_model bag;
    int pick;
    if (free_slots.size() == 0 || age_order.size() >= MAX_ACTIVE || stop_new_bags) return;
    if (bags_allocated >= TOTAL_BAGS) return;
    pick = $urandom_range(free_slots.size() - 1);
    bag  = new(free_slots[pick], bags_allocated);
    free_slots.delete(pick);
    slots[bag.slot] = bag;
    age_order.push_back(bag);
    bags_allocated++;
  endfunction

  // ACCEPTED RECORD
  function automatic void record_accepted(record_t record);
    bag_model bag;
    bit [`VD_CAUSE_W-1:0] cause;
    bit nibble;
    if (record.stale) return;
    bag = slots[record.slot];
    cause = record.cause;
    nibble = record.fmt[`VD_FMT_NIBBLE];
    if (nibble) int4_records++;
    if (record.fmt[`VD_FMT_ROWWISE] && cause == 0) begin
      scale_classes[half_class(record.header[15:0])]++;
      bias_classes[half_class(record.header[31:16])]++;
      if (!fp16_finite(record.header[15:0]) || !fp16_finite(record.header[31:16])) begin
        cause = 8'd1 << `VD_CAUSE_ROW_QPARAM;
        qparam_records++;
      end
    end
    if (cause == 0) begin
      format_modes[record.fmt][record.mode]++;
      for (int pass = 0; pass < (nibble ? 2 : 1); pass++) begin
        int word;
        int address;
        pass_t terms;
        word = nibble ? 2 * record.beat + pass : record.beat;
        terms = dequantize(record.fmt, record.frac, record.header, record.data, word, record.mode,
                           record.weight);
        bag.pool_pass(word, terms);
        foreach (terms.clamped[lane]) clamps_expected += terms.clamped[lane];
        address = record.slot * 8 + word;
        for (int distance = 1; distance <= 3; distance++)
        if (recent_addr[distance-1] == address) same_word_pairs[distance]++;
        recent_addr[2] = recent_addr[1];
        recent_addr[1] = recent_addr[0];
        recent_addr[0] = address;
      end
    end else if (record.last) begin
      bag.cause |= cause;
    end
    if (record.last) begin
      count_t count;
      count.slot  = record.slot;
      count.gen   = record.gen;
      count.cause = cause;
      expected_counts.push_back(count);
    end
  endfunction

  // MONITORS
  bit pb_fired;
  bit rt_fired;
  bit count_seen;
  count_t count_value;

  always @(posedge clk) begin
    pb_fired   <= pb_valid && pb_ready && !abort;
    rt_fired   <= rt_valid && rt_ready && !abort;
    count_seen <= 1'b0;
    if (rst_n && !abort && pc_valid) begin
      count_seen <= 1'b1;
      count_value.slot <= pc_slot;
      count_value.gen <= pc_gen;
      count_value.cause <= pc_cause;
    end
    // an INT8 record waits only on a full FIFO
    if (pb_valid && !pb_ready && !pb_fmt[`VD_FMT_NIBBLE]) pb_full_cycles++;
    if (ro_valid && !ro_ready) ro_stall_cycles++;
  end

  // Clamped terms land after their pass is accepted, so the counts agree whenever the unit is
  // empty.
  always @(posedge clk) begin
    if (rst_n && !abort) begin
      clamps_seen += evt_dq_clamp;
      if (idle) begin
        clamp_checks++;
        if (clamps_seen != clamps_expected) begin
          $error("%0d clamped terms counted, %0d expected", clamps_seen, clamps_expected);
          errors++;
          clamps_seen = clamps_expected;
        end
      end
    end
  end

  // readout words and freed slots
  always @(posedge clk) begin
    if (rst_n && !abort && ro_valid && ro_ready) begin
      word_t word;
      checks++;
      words_checked++;
      last_progress = cycle_count;
      if (expected_words.size() == 0) begin
        $error("readout word with none expected");
        errors++;
      end else begin
        word = expected_words.pop_front();
        if (ro_data !== word.data) begin
          $error("slot %0d beat %0d mode %0d word differs", word.bag.slot, word.beat,
                 word.bag.mode);
          for (int lane = 0; lane < LANES; lane++) begin
            if (ro_data[lane*32+:32] !== word.data[lane*32+:32]) begin
              $display("  lane %0d: %h, expected %h", lane, ro_data[lane*32+:32],
                       word.data[lane*32+:32]);
              break;
            end
          end
          errors++;
        end
        if (ro_beat !== 3'(word.beat) || ro_last !== word.last || ro_bank !== word.bag.bank ||
            ro_table !== word.bag.table_index || ro_mode !== word.bag.mode ||
            ro_beats !== 4'(word.bag.words) || ro_cause !== word.bag.cause ||
            ro_count !== 11'(word.bag.length) || ro_recip_addr !== 10'(word.bag.length - 1) || ro_emb_addr !== word.bag.emb_addr ||
            ro_stat_addr !== word.bag.stat_addr || ro_job_last !== word.bag.job_last) begin
          $error("slot %0d beat %0d fields differ", word.bag.slot, word.beat);
          errors++;
        end
      end
    end
    if (rst_n && !abort && rt_free_valid) begin
      checks++;
      if (reading.size() == 0 || reading[0].slot != int'(rt_free_slot)) begin
        $error("slot %0d freed out of order", rt_free_slot);
        errors++;
      end else begin
        bag_model bag;
        bag = reading.pop_front();
        free_slots.push_back(bag.slot);
        slots[bag.slot] = null;
      end
    end
  end

  // DRIVER
  record_t current;
  bit current_valid;

  task automatic drive_cycle();
    // count reported contributions
    if (count_seen) begin
      count_t expect_count;
      checks++;
      counts_checked++;
      last_progress = cycle_count;
      if (expected_counts.size() == 0) begin
        $error("contribution of slot %0d with none expected", count_value.slot);
        errors++;
      end else begin
        expect_count = expected_counts.pop_front();
        if (count_value.slot != expect_count.slot || count_value.gen !== expect_count.gen ||
            count_value.cause !== expect_count.cause) begin
          $error("contribution slot %0d gen %0d cause %h, expected %0d %0d %h", count_value.slot,
                 count_value.gen, count_value.cause, expect_count.slot, expect_count.gen,
                 expect_count.cause);
          errors++;
        end else begin
          slots[expect_count.slot].done++;
        end
      end
    end

    // fan-out beats
    if (pb_fired && current_valid) begin
      record_accepted(current);
      current_valid = 1'b0;
    end
    if (!current_valid) begin
      if (records.size() == 0) make_row();
      if (records.size() != 0 && $urandom_range(99) < pb_percent) begin
        current = records.pop_front();
        current_valid = 1'b1;
      end
    end
    pb_valid = current_valid;
    if (current_valid) begin
      pb_slot   = 6'(current.slot);
      pb_gen    = current.gen;
      pb_beat   = 3'(current.beat);
      pb_data   = current.data;
      pb_weight = current.weight;
      pb_mode   = current.mode;
      pb_cause  = current.cause;
      pb_last   = current.last;
      pb_fmt    = current.fmt;
      pb_frac   = 5'(current.frac);
      pb_qhdr   = current.header;
    end

    // retirement of the oldest bag once complete
    if (rt_fired) begin
      bag_model bag;
      bag = age_order.pop_front();
      for (int beat = 0; beat < bag.words; beat++) begin
        word_t word;
        word.data = bag.word(beat);
        word.beat = beat;
        word.last = (beat == bag.words - 1);
        word.bag  = bag;
        if (!bag.written[beat]) unwritten_words++;
        if (bag.mode == `VD_MODE_MAX && bag.zero_seen && bag.written[beat]) begin
          for (int lane = 0; lane < LANES; lane++) if (bag.acc[beat][lane] < 0) zero_rule_lanes++;
        end
        expected_words.push_back(word);
      end
      realigned[bag.fmt][bag.words]++;
      if (bag.elems < bag.words * 64 - bag.shift) masked_bags++;
      reading.push_back(bag);
      bags_retired++;
      last_progress = cycle_count;
      rt_valid = 1'b0;
    end

    // an offer is held until it is taken
    if (!rt_valid && age_order.size() != 0 && age_order[0].done == age_order[0].length &&
        $urandom_range(
            3
        ) != 0) begin
      bag_model bag;
      bag      = age_order[0];
      rt_valid = 1'b1;
      rt_slot  = 6'(bag.slot);
      rt_bank  = bag.bank;
      rt_table = bag.table_index;
      rt_mode  = bag.mode;
      rt_beats = 4'(bag.words);
      // a bag with a cause may bring any element count
      if (bag.cause != 0 && $urandom_range(1) == 0) bag.elems = $urandom_range(1023);
      rt_fmt       = bag.fmt;
      rt_elems     = 10'(bag.elems);
      rt_cause     = bag.cause;
      rt_count     = 11'(bag.length);
      rt_zero_seen = bag.zero_seen;
      rt_emb_addr  = bag.emb_addr;
      rt_stat_addr = bag.stat_addr;
      rt_job_last  = bag.job_last;
    end

    allocate_bag();
    ro_ready = ($urandom_range(99) < ro_percent);
  endtask

  // ABORT
  task automatic do_abort();
    abort = 1'b1;
    @(posedge clk);
    #1;
    cur_gen = cur_gen + 1'b1;
    aborts++;
    clamps_expected = 0;
    clamps_seen = 0;
    @(negedge clk);
    abort = 1'b0;

    // The old generation is gone, though a few of its beats still arrive. A beat made with a
    // later generation to be dropped would now match, so it takes another.
    foreach (records[i]) begin
      records[i].stale = 1'b1;
      if (records[i].gen == cur_gen) records[i].gen = cur_gen + 3'($urandom_range(7, 1));
    end
    if (current_valid) begin
      current.stale = 1'b1;
      if (current.gen == cur_gen) current.gen = cur_gen + 3'($urandom_range(7, 1));
    end
    expected_words.delete();
    expected_counts.delete();
    age_order.delete();
    reading.delete();
    free_slots.delete();
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slots[slot] = null;
      free_slots.push_back(slot);
    end
    rt_valid = 1'b0;
    last_progress = cycle_count;
  endtask

  // MAIN
  initial begin
    rst_n = 1'b0;
    abort = 1'b0;
    cur_gen = 3'd0;
    pb_valid = 1'b0;
    rt_valid = 1'b0;
    ro_ready = 1'b0;
    pb_slot = '0;
    pb_gen = '0;
    pb_beat = '0;
    pb_data = '0;
    pb_weight = '0;
    pb_mode = '0;
    pb_cause = '0;
    pb_last = 1'b0;
    pb_fmt = `VD_FMT_INT8;
    pb_frac = '0;
    pb_qhdr = '0;
    rt_fmt = `VD_FMT_INT8;
    rt_elems = '0;
    rt_slot = '0;
    rt_bank = 1'b0;
    rt_table = '0;
    rt_mode = '0;
    rt_beats = '0;
    rt_cause = '0;
    rt_count = '0;
    rt_zero_seen = 1'b0;
    rt_emb_addr = '0;
    rt_stat_addr = '0;
    rt_job_last = 1'b0;
    current_valid = 1'b0;
    stop_new_bags = 1'b0;
    recent_addr = '{-1, -1, -1};
    for (int slot = 0; slot < NUM_SLOTS; slot++) free_slots.push_back(slot);
    pb_percent = 100;
    ro_percent = 100;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    while (bags_allocated < TOTAL_BAGS || age_order.size() != 0 || reading.size() != 0 ||
           records.size() != 0 || current_valid) begin
      // traffic phases
      if (cycle_count % 500 == 0) begin
        pb_percent = ($urandom_range(2) == 0) ? 100 : $urandom_range(100, 30);
        ro_percent = ($urandom_range(2) == 0) ? 100 : $urandom_range(100, 10);
      end
      if (bags_retired > 100 && aborts < 8 && $urandom_range(1999) == 0) begin
        do_abort();
        continue;
      end
      drive_cycle();
      @(negedge clk);
    end

    // wait for the last readout and check the unit empties
    pb_valid = 1'b0;
    rt_valid = 1'b0;
    ro_ready = 1'b1;
    repeat (50) @(negedge clk);
    checks++;
    if (!idle || expected_words.size() != 0 || expected_counts.size() != 0) begin
      $error("not idle at the end: idle %b, %0d words and %0d counts outstanding", idle,
             expected_words.size(), expected_counts.size());
      errors++;
    end

    $display("bags %0d, words %0d, counts %0d, checks %0d", bags_retired, words_checked,
             counts_checked, checks);
    $display("same word at distance 1/2/3: %0d/%0d/%0d, pb full %0d, ro stalls %0d",
             same_word_pairs[1], same_word_pairs[2], same_word_pairs[3], pb_full_cycles,
             ro_stall_cycles);
    $display("stale %0d, flagged %0d, aborts %0d, zero-rule lanes %0d, unwritten words %0d",
             stale_sent, flagged_sent, aborts, zero_rule_lanes, unwritten_words);
    if (same_word_pairs[1] == 0 || same_word_pairs[2] == 0 || same_word_pairs[3] == 0) begin
      $error("back-to-back beats to one word not covered");
      errors++;
    end
    if (pb_full_cycles == 0 || ro_stall_cycles == 0 || stale_sent == 0 || flagged_sent == 0 ||
        aborts == 0 || zero_rule_lanes == 0 || unwritten_words == 0) begin
      $error("a corner case was not reached");
      errors++;
    end

    // row formats
    $display("INT4 records %0d, ROW_QPARAM records %0d, header lanes %0d, masked bags %0d",
             int4_records, qparam_records, header_lanes, masked_bags);
    $display("ties up/down %0d/%0d, limits %0d/%0d/%0d/%0d, weighted clamps %0d, clamp checks %0d",
             ties_up, ties_down, at_max, past_max, at_min, past_min, weighted_clamps, clamp_checks);
    $display("fixed point shifted by 20/21: %0d/%0d", fixed_largest, fixed_smallest_saturated);
    if (int4_records == 0 || qparam_records == 0 || header_lanes == 0 || masked_bags == 0 ||
        ties_up == 0 || ties_down == 0 || at_max == 0 || past_max == 0 || at_min == 0 ||
        past_min == 0 || weighted_clamps == 0 || clamp_checks == 0 || fixed_largest == 0 ||
        fixed_smallest_saturated == 0) begin
      $error("a row-format corner case was not reached");
      errors++;
    end
    foreach (scale_classes[class_index]) begin
      if (scale_classes[class_index] == 0 || bias_classes[class_index] == 0) begin
        $error("header class %0d not taken in the scale (%0d) or the bias (%0d)", class_index,
               scale_classes[class_index], bias_classes[class_index]);
        errors++;
      end
    end
    foreach (format_modes[fmt, mode]) begin
      if (format_modes[fmt][mode] == 0) begin
        $error("no data record of format %0d in mode %0d", fmt, mode);
        errors++;
      end
    end
    for (int words = 1; words <= 8; words++) begin
      for (int fmt = 0; fmt < 4; fmt++) begin
        if ((fmt % 2 == 0 || words % 2 == 0) && realigned[fmt][words] == 0) begin
          $error("no bag of format %0d with %0d words read out", fmt, words);
          errors++;
        end
      end
    end
    if (checks == 0) begin
      $error("no checks ran");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
