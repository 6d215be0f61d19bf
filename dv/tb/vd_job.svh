typedef class vd_table;

// GENERATOR KNOBS
class vd_knobs;
  int samples_min = 1;
  int samples_max = 4;
  int features_min = 1;
  int features_max = 6;
  int tables_min = 1;
  int tables_max = 4;
  int len_min = 0;
  int len_max = 24;
  int empty_pct = 5;
  int long_pct = 0;  // bags of exactly MAX_BAG IDs
  int malformed_pm = 0;  // per mille of bags
  int bad_table_pct = 0;
  int bad_table_num_pct = 0;
  int size_mismatch_pct = 0;
  int hashed_pct = 50;
  int cache_mask_pct = 0;  // tables with a nonzero cache way mask
  int policy_mask = 7;
  int modes_mask = 15;
  int beats_min = 1;
  int beats_max = 8;
  int rows_mask = 31;  // small, medium, exactly 2^32, large, fixed
  longint unsigned fixed_rows = 1 << 20;
  int oor_pct = 10;  // direct IDs at or above the row count
  int repeat_pct = 10;  // ID repeated from the same bag
  int hot_pct = 0;  // ID taken from a job-wide hot set
  int hot_count = 1;
  bit one_table_per_feature = 0;
  bit weights_unaligned = 1;
  int start_offset_max = 6;
  int reuse_tables_pct = 0;  // jobs that take the previous job's table set and hot IDs
  int reuse_move_pct = 0;  // of those, jobs that move one table's base
  int reuse_keep_pct = 90;  // of those, jobs that ask to keep the cache

  // row formats
  // Nothing below is drawn while fmt_mask selects INT8 alone and the shares are 0, so the
  // random streams of release 1.0 cases stay as they were.
  int fmt_mask = 1 << FMT_INT8;  // formats a new table draws from, one bit a format
  int frac_min = 0;
  int frac_max = 12;
  int int4_wide_pct = 0;  // INT4 tables that keep R above 4 (bad tables)
  int format_bad_pct = 0;  // tables or features that break one format rule
  int elems_pct = 0;  // features with Df from 1 to C - 1
  int elems_over_pct = 0;  // features with Df above C (bad tables)
  int nonfinite_pm = 0;  // per mille of row-wise rows with a non-finite scale or bias
  int header_mask = 1 << HDR_RANGE;  // header classes of the finite rows

  // cache
  int mask_mode = MASKS_OFF;
  bit [3:0] mask_value = 4'hF;
  int keep_pct = -1;  // negative leaves the keep-cache bit to the control draw
  int zipf_milli = 0;  // Zipf exponent times 1,000; 0 draws IDs uniformly
  longint zipf_rows = 1 << 20;
  vd_table shared_tables[$];  // tables a new job takes instead of drawing its own

  // packed ID streams
  // Nothing below is drawn while packed_pct is 0, so the random streams of raw jobs stay as
  // they were.
  int packed_pct = 0;  // jobs with packed IDs
  int varint_lengths = 0;  // lengths a varint is padded to, bit n for n bytes; 0 keeps the shortest
  int overlong_pct = 0;  // varints padded past their shortest form to a random length
  int wide_delta_pct = 0;  // IDs at least 2^62 away from the previous one, so bit 63 of the zigzag
  int range_back_pct = 0;  // bags made BAD_OFFSETS by a range that ends before it starts
  int range_gap_pct = 0;  // bags that read no IDs and get junk bytes as their range
  int stream_lead_max = 40;  // junk bytes before the first range
  int stream_tail_max = 8;  // junk bytes after the last range

  // row ports
  // Nothing below is drawn while every table is on port 0 and no offset kind is chosen, so the
  // random streams of release 1.2 cases stay as they were.
  int place_mask = 1 << PLACE_PORT0;  // places a new table draws from, one bit a place
  int row1_kinds = 0;  // port-1 offset kinds a job draws from, ROW1_* bits
  bit [31:0] row1_fixed;  // the offset of kind ROW1_FIXED
endclass

// PORT-1 OFFSET KINDS
localparam int ROW1_ZERO = 0;
localparam int ROW1_SMALL = 1;  // 1 to 2^16 - 1 pages
localparam int ROW1_ANY = 2;  // any 32-bit value
localparam int ROW1_TOP = 3;  // within 255 of 2^32 - 1, an offset near 2^44 bytes
localparam int ROW1_FIXED = 4;

// VARINT CODING
class vd_varint;
  static function longint unsigned zigzag(longint unsigned delta);
    return (delta << 1) ^ (delta[63] ? 64'hFFFF_FFFF_FFFF_FFFF : 64'd0);
  endfunction

  static function int shortest(longint unsigned value);
    int length = 1;
    while (length < MAX_VARINT && (value >> (7 * length)) != 0) length++;
    return length;
  endfunction

  // One varint of the given length, padded with empty groups; 0 or a length below the shortest
  // gives the shortest form
  static function void append(inout byte code[$], input longint unsigned value, input int length = 0);
    if (length < shortest(value)) length = shortest(value);
    for (int i = 0; i < length; i++) begin
      bit [7:0] group;
      group = (i < MAX_VARINT - 1) ? 8'((value >> (7 * i)) & 64'h7F) : 8'(value >> 63);
      if (i < length - 1) group[7] = 1;
      code.push_back(byte'(group));
    end
  endfunction

  // IDs of one bag as zigzag deltas from 0, each varint in the given length or the shortest
  static function void encode(input longint unsigned ids[$], input int length, inout byte code[$]);
    longint unsigned previous = 0;
    foreach (ids[j]) begin
      append(code, zigzag(ids[j] - previous), length);
      previous = ids[j];
    end
  endfunction
endclass

// One bag's range in a packed stream. A range with back set ends back bytes before it starts,
// and the next bag's range starts there.
class vd_bag_code;
  byte code[$];
  int sizes[$];  // byte length of each varint, empty for a range of raw bytes
  int back;
endclass

// HOST ADDRESS ALLOCATOR
class vd_alloc;
  longint unsigned next_address = 64'h0000_0010_0000_0000;
  int table_uid = 0;
  vd_table last_tables[$];
  longint unsigned last_hot_ids[$];

  function longint unsigned take(longint unsigned size, int align, int gap_max = 256);
    longint unsigned address;
    address = next_address + $urandom_range(gap_max, 0);
    address = (address + align - 1) / align * align;
    next_address = address + size;
    return address;
  endfunction

  // Every table gets its own 4 TB region, so the row port address names the table
  function longint unsigned table_region();
    table_uid++;
    return longint'(table_uid) << 42;
  endfunction
endclass

// TABLE DESCRIPTOR
class vd_table;
  rand bit [3:0] beats;
  rand bit [1:0] mode;
  rand bit [1:0] policy;
  rand bit [2:0] rows_kind;
  int beats_min = 1;
  int beats_max = 8;
  int modes_mask = 15;
  int policy_mask = 7;
  int rows_mask = 31;

  longint unsigned base;
  longint unsigned rows;
  longint unsigned seed;
  int mult;
  bit [7:0] shift;
  bit hashed;
  bit [3:0] mask;
  bit [1:0] format;
  bit [4:0] frac;
  bit reserved29;
  bit reserved31;  // byte 31 bit 7
  bit [1:0] place;  // byte 31 bits 6:5
  longint unsigned fixed_rows;
  int hashed_pct = 50;
  int cache_mask_pct = 0;
  longint unsigned region;
  int fmt_mask = 1 << FMT_INT8;
  int frac_min = 0;
  int frac_max = 12;
  int int4_wide_pct = 0;
  int nonfinite_pm = 0;
  int header_mask = 1 << HDR_RANGE;
  int place_mask = 1 << PLACE_PORT0;
  static int row_ports = 2;  // ROW_PORTS of the design

  constraint c_beats {
    beats >= beats_min;
    beats <= beats_max;
  }
  constraint c_mode {((modes_mask >> mode) & 1) == 1;}
  constraint c_policy {
    policy != 3;
    ((policy_mask >> policy) & 1) == 1;
  }
  constraint c_rows {
    rows_kind < 5;
    ((rows_mask >> rows_kind) & 1) == 1;
  }

  function void post_randomize();
    case (rows_kind)
      0: rows = $urandom_range(64, 1);
      1: rows = $urandom_range(1 << 20, 65);
      2: rows = 64'd1 << 32;
      3: rows = (longint'($urandom) << 1 | 64'($urandom_range(1, 0))) % (64'd1 << 32) + 1;
      default: rows = fixed_rows;
    endcase
    hashed = ($urandom_range(99) < hashed_pct);
    seed   = {$urandom, $urandom};
    shift  = 8'($urandom_range(8, 0));
    if ($urandom_range(5) == 0) shift = 8'($urandom_range(31, 0));
    case ($urandom_range(
        5
    ))
      0: mult = $urandom_range(3) == 0 ? INT_MIN : INT_MAX;
      1: mult = int'($urandom);
      2: mult = -int'($urandom_range(32'h7FFF_FFFF, 32'h0010_0000));
      default: mult = int'($urandom_range(32'h7FFF_FFFF, 32'h0010_0000));
    endcase
    if (mode == MODE_SUM || mode == MODE_WEIGHTED) begin
      // Scale sums down so most lanes land inside INT8
      if ($urandom_range(3) != 0) mult = mult / 64;
    end
    mask = 0;
    if (cache_mask_pct != 0 && $urandom_range(99) < cache_mask_pct)
      mask = 4'($urandom_range(15, 1));
    reserved29 = 0;
    reserved31 = 0;
    place = PLACE_PORT0;
    format = FMT_INT8;
    frac = 0;
    base = region + 64 * longint'($urandom_range(32'h00FF_FFFF, 0));
    if (fmt_mask != 1 << FMT_INT8) draw_format();
    if (place_mask != 1 << PLACE_PORT0) draw_place();
  endfunction

  function void draw_place();
    int choices[$];
    for (int p = 0; p < 4; p++) if (place_mask[p]) choices.push_back(p);
    if (choices.size() != 0) place = 2'(choices[$urandom_range(choices.size() - 1)]);
  endfunction

  // A place the design has no port for
  static function bit bad_place(bit [1:0] place);
    return place == PLACE_BAD || (row_ports == 1 && place != PLACE_PORT0);
  endfunction

  function bit place_bad();
    return bad_place(place);
  endfunction

  function void draw_format();
    int choices[$];
    for (int f = 0; f < 4; f++) if (fmt_mask[f]) choices.push_back(f);
    if (choices.size() == 0) return;
    format = 2'(choices[$urandom_range(choices.size() - 1)]);
    frac = 5'($urandom_range(frac_max, frac_min));
    if (format[1]) shift = 8'(shift + frac > 31 ? 31 : shift + frac);
    if (format[0] && beats > MAX_INT4_BEATS && $urandom_range(99) >= int4_wide_pct) begin
      if (beats_min > MAX_INT4_BEATS) format[0] = 0;
      else beats = 4'($urandom_range(beats_max < MAX_INT4_BEATS ? beats_max : MAX_INT4_BEATS,
                                     beats_min));
    end
  endfunction

  function bit bad();
    return bad_fields() || place_bad();
  endfunction

  // Every rule but the place
  function bit bad_fields();
    return base[5:0] != 0 || rows == 0 || rows > (64'd1 << 32) || shift > 31 || beats == 0 ||
        beats > 8 || policy == 3 || reserved29 || reserved31 || frac > MAX_FRAC ||
        (format[0] && beats > MAX_INT4_BEATS);
  endfunction

  function bit rowwise();
    return format[1];
  endfunction

  // Output beats Rf and element capacity C of the table's rows
  function int out_beats();
    return beats * (format[0] ? 2 : 1);
  endfunction

  function int capacity();
    return vd_ref::capacity(format, beats);
  endfunction

  // Break one rule of the table descriptor
  function void break_rule(int rule);
    case (rule % 9)
      0: base += 32;
      1: rows = 0;
      2: rows = (64'd1 << 32) + 1 + $urandom_range(1000);
      3: shift = 8'($urandom_range(255, 32));
      4: beats = 0;
      5: beats = 4'($urandom_range(15, 9));
      6: policy = 3;
      7: reserved29 = 1;
      // The draws of release 1.0 stay, mapped onto fields that are still reserved or out of range
      default: begin
        if ($urandom_range(1)) break_high_bits(3'($urandom_range(3, 1)));
        else begin
          bit [2:0] high;
          {high, frac} = 8'($urandom_range(255, 1));
          break_high_bits(high);
          if (high == 0 && frac <= MAX_FRAC) frac = 5'(MAX_FRAC + 1 + frac % 7);
        end
      end
    endcase
  endfunction

  // Byte 31 bits 7:5 from a draw of release 1.2, when all three were reserved. A nonzero draw
  // that would now name port 1 or striping sets bit 7 as well, so it stays a bad table.
  function void break_high_bits(bit [2:0] high);
    {reserved31, place} = high;
    if (high != 0 && !reserved31 && place != PLACE_BAD) reserved31 = 1;
  endfunction

  // Break one format rule of the table descriptor
  function string break_format_rule(int rule);
    case (rule % 3)
      0: begin
        frac = 5'($urandom_range(31, MAX_FRAC + 1));
        return "F above 24";
      end
      1: begin
        break_high_bits(3'($urandom_range(7, 1)));
        return "byte 31 bit 7 set or place 3";
      end
      default: begin
        format[0] = 1;
        beats = 4'($urandom_range(8, MAX_INT4_BEATS + 1));
        return "INT4 rows of more than 4 beats";
      end
    endcase
  endfunction

  function void pack(output byte data[32]);
    for (int i = 0; i < 8; i++) begin
      data[i] = byte'(base >> (8 * i));
      data[8+i] = byte'(rows >> (8 * i));
      data[16+i] = byte'(seed >> (8 * i));
    end
    for (int i = 0; i < 4; i++) data[24+i] = byte'(mult >> (8 * i));
    data[28] = shift;
    data[29] = {reserved29, policy, hashed, beats};
    data[30] = {mask, format, mode};
    data[31] = {reserved31, place, frac};
  endfunction

  // Address of row r as if the table were on port 0
  function longint unsigned row_address(longint unsigned row);
    return base + row * 64 * beats;
  endfunction

  // Port and byte address of row r, with the job's port-1 offset in 4 KB units
  function void locate(input longint unsigned row, input bit [31:0] row1_offset, output bit port,
                       output longint unsigned address);
    longint unsigned offset;
    offset = longint'(row1_offset) << 12;
    case (place)
      PLACE_PORT1: begin
        port = 1;
        address = base + row * 64 * beats + offset;
      end
      PLACE_STRIPED: begin
        port = row[0];
        address = base + (row >> 1) * 64 * beats + (port ? offset : 64'd0);
      end
      default: begin
        port = 0;
        address = base + row * 64 * beats;
      end
    endcase
  endfunction

  // Rows the table keeps on a port
  function longint unsigned port_rows(bit port);
    case (place)
      PLACE_PORT0: return port ? 0 : rows;
      PLACE_PORT1: return port ? rows : 0;
      PLACE_STRIPED: return port ? rows / 2 : rows - rows / 2;
      default: return 0;
    endcase
  endfunction

  function string describe();
    string text;
    text = $sformatf(
        "base 0x%0h rows %0d beats %0d %s policy %0d mode %0d mult %0d shift %0d",
        base,
        rows,
        beats,
        hashed ? "hashed" : "direct",
        policy,
        mode,
        mult,
        shift
    );
    if (format != FMT_INT8 || frac != 0) text = {text, $sformatf(" format %0d F %0d", format, frac)};
    if (place != PLACE_PORT0) text = {text, $sformatf(" place %0d", place)};
    return text;
  endfunction
endclass

// JOB
class vd_job;
  rand bit [31:0] samples;
  rand bit [7:0] features;
  rand bit [7:0] tables;
  vd_knobs knobs;
  vd_alloc alloc;

  // descriptor
  int index;
  bit [31:0] control;
  bit [15:0] proj_cols;
  bit [31:0] stride;
  longint unsigned table_addr;
  longint unsigned fmap_addr;
  longint unsigned offsets_addr;
  longint unsigned ids_addr;
  longint unsigned weights_addr;
  bit [31:0] num_ids;
  longint unsigned emb_addr;
  longint unsigned status_addr;
  longint unsigned record_addr;
  longint unsigned dense_addr;
  longint unsigned inter_addr;
  longint unsigned proj_addr;
  int inter_mult;
  bit [7:0] inter_shift;
  bit [31:0] tag;
  bit [31:0] row1_offset;  // port-1 offset in 4 KB units
  bit row1_set;  // drawn by the generator or set by a case, else a new word at each packing

  vd_table tbl[$];
  bit [7:0] fmap_table[$];
  bit [3:0] fmap_beats[$];
  bit [9:0] fmap_elems[$];  // Df, 0 for the capacity
  bit [9:0] fmap_reserved[$];  // entry bits 31:22
  bit [31:0] fmap_offset[$];
  bit [31:0] offsets[$];
  longint unsigned ids[$];
  byte weights[$];
  byte dense[];  // B dense vectors of 64*R0 bytes
  byte proj_weights[];  // W, D x P, row-major

  // packed ID stream, with the pairs' byte offsets b[k] beside offsets[k]
  bit [31:0] byte_offsets[$];
  bit [31:0] id_bytes;  // L
  byte id_stream[$];  // the L bytes at ids_addr, and any beyond L
  vd_bag_code bag_codes[$];
  byte stream_lead[$];
  byte stream_tail[$];
  longint unsigned ids_room;  // bytes allocated at ids_addr
  vd_packed_outcome decoded[int];  // each bag's range decoded without error beats

  // run state, filled by the scoreboard
  bit fetched;
  longint desc_ar_cycle = -1;
  longint desc_ar_run_cycle = -1;
  longint desc_r_cycle = -1;
  longint record_aw_cycle = -1;
  longint record_offer_cycle = -1;
  longint last_b_cycle = -1;
  longint record_w_cycle = -1;
  longint record_b_cycle = -1;
  int writes_open;
  int writes_total;
  bit write_err;
  bit record_err;
  bit record_seen;
  bit dropped;  // lost to a reset
  bit checked;
  bit [31:0] status_words[$];
  bit evaluated;  // every bag checked against the model
  bit reused;  // table set and hot IDs taken from the previous job
  bit moved;  // and one table's base moved
  bit desc_err;  // the descriptor itself was answered with an error
  bit table_err;  // table descriptors or feature map answered with an error

  constraint c_shape {
    samples >= knobs.samples_min;
    samples <= knobs.samples_max;
    features >= knobs.features_min;
    features <= knobs.features_max;
    tables >= knobs.tables_min;
    tables <= knobs.tables_max;
  }

  function int bags();
    return samples * features;
  endfunction

  // Feature f maps to a good table whose Rf and C fit the entry
  function bit feature_table_ok(int f);
    vd_table table_desc;
    if (fmap_table[f] >= tables) return 0;
    table_desc = tbl[fmap_table[f]];
    if (table_desc.bad() || table_desc.out_beats() != fmap_beats[f]) return 0;
    return fmap_elems.size() <= f || fmap_elems[f] <= table_desc.capacity();
  endfunction

  // A table of another format than INT8, or a feature with a Df of its own
  function bit uses_formats();
    foreach (tbl[t]) if (tbl[t].format != FMT_INT8) return 1;
    foreach (fmap_elems[f]) if (fmap_elems[f] != 0) return 1;
    return 0;
  endfunction

  function int feature_elems(int f);
    return fmap_elems.size() > f ? int'(fmap_elems[f]) : 0;
  endfunction

  // Largest output row size of the job's features
  function int r0();
    int largest = 0;
    foreach (fmap_beats[f]) if (fmap_beats[f] > largest) largest = fmap_beats[f];
    return largest;
  endfunction

  function vd_inter_shape inter_shape();
    vd_inter_shape shape = new();
    shape.features = features;
    shape.r0 = r0();
    shape.diag = control[JC_DIAG];
    shape.int32 = control[JC_INT32];
    shape.project = control[JC_PROJECT];
    shape.cols = proj_cols;
    shape.mult = inter_mult;
    shape.shift = inter_shift;
    return shape;
  endfunction

  function void post_randomize();
    longint unsigned hot_ids[$];
    int position;
    int start;
    int lengths[$];
    int total;

    // tables
    // Reused tables are copies, because the previous job's model still reads its own.
    tbl.delete();
    reused = knobs.reuse_tables_pct != 0 && alloc.last_tables.size() != 0 &&
        $urandom_range(99) < knobs.reuse_tables_pct;
    if (reused) begin
      tables = 8'(alloc.last_tables.size());
      foreach (alloc.last_tables[t]) begin
        vd_table copy = new alloc.last_tables[t];
        tbl.push_back(copy);
      end
      moved = $urandom_range(99) < knobs.reuse_move_pct;
      if (moved) begin
        int t = $urandom_range(tables - 1);
        tbl[t].base = tbl[t].region + 64 * longint'($urandom_range(32'h00FF_FFFF, 0));
      end
    end
    if (!reused && knobs.shared_tables.size() != 0) begin
      tables = knobs.shared_tables.size();
      foreach (knobs.shared_tables[t]) tbl.push_back(knobs.shared_tables[t]);
    end
    for (int t = tbl.size(); t < tables && !reused; t++) begin
      vd_table table_desc = new();
      table_desc.beats_min = knobs.beats_min;
      table_desc.beats_max = knobs.beats_max;
      table_desc.modes_mask = knobs.modes_mask;
      table_desc.policy_mask = knobs.policy_mask;
      table_desc.rows_mask = knobs.rows_mask;
      table_desc.fixed_rows = knobs.fixed_rows;
      table_desc.hashed_pct = knobs.hashed_pct;
      table_desc.cache_mask_pct = knobs.cache_mask_pct;
      table_desc.fmt_mask = knobs.fmt_mask;
      table_desc.frac_min = knobs.frac_min;
      table_desc.frac_max = knobs.frac_max;
      table_desc.int4_wide_pct = knobs.int4_wide_pct;
      table_desc.nonfinite_pm = knobs.nonfinite_pm;
      table_desc.header_mask = knobs.header_mask;
      table_desc.place_mask = knobs.place_mask;
      table_desc.region = alloc.table_region();
      if (!table_desc.randomize()) vd_log::error("table randomization failed");
      if ($urandom_range(99) < knobs.bad_table_pct) table_desc.break_rule($urandom);
      if (knobs.format_bad_pct != 0 && $urandom_range(99) < knobs.format_bad_pct)
        void'(table_desc.break_format_rule($urandom));
      tbl.push_back(table_desc);
    end
    if (knobs.shared_tables.size() == 0 && !reused) assign_masks();

    // feature map and output placement
    fmap_table.delete();
    fmap_beats.delete();
    fmap_elems.delete();
    fmap_reserved.delete();
    fmap_offset.delete();
    position = 0;
    for (int f = 0; f < features; f++) begin
      int table_number;
      int beats;
      table_number = knobs.one_table_per_feature ? f % tables : $urandom_range(tables - 1);
      if ($urandom_range(99) < knobs.bad_table_num_pct)
        table_number = tables + $urandom_range(255 - tables);
      beats = (table_number < tables && tbl[table_number].beats inside {[1 : 8]}) ?
          tbl[table_number].beats : $urandom_range(8, 1);
      if (table_number < tables && tbl[table_number].out_beats() inside {[1 : 8]})
        beats = tbl[table_number].out_beats();
      if ($urandom_range(99) < knobs.size_mismatch_pct) beats = beats % 8 + 1;
      if ($urandom_range(3) == 0) position += 64;
      fmap_table.push_back(8'(table_number));
      fmap_beats.push_back(4'(beats));
      fmap_reserved.push_back(10'(($urandom_range(3) == 0 ? 20'($urandom) : 20'd0) >> 10));
      fmap_elems.push_back(table_number < tables ? draw_elems(tbl[table_number]) : 10'd0);
      fmap_offset.push_back(position);
      position += 64 * beats;
    end
    stride = position + 64 * $urandom_range(2, 0);
    if (features > 1 && $urandom_range(3) == 0) begin
      // Reverse the placement so feature order and output order differ
      for (int f = 0; f < features; f++) begin
        fmap_offset[f] = stride - fmap_offset[f] - 64 * fmap_beats[f];
      end
    end

    // bag lengths
    for (int k = 0; k < bags(); k++) begin
      int length;
      length = $urandom_range(knobs.len_max, knobs.len_min);
      if ($urandom_range(99) < knobs.empty_pct) length = 0;
      if ($urandom_range(99) < knobs.long_pct) length = MAX_BAG;
      if ($urandom_range(999) < knobs.malformed_pm && $urandom_range(2) == 0) begin
        length = MAX_BAG + 1 + $urandom_range(40);
      end
      lengths.push_back(length);
    end

    // offsets
    start = $urandom_range(knobs.start_offset_max, 0);
    offsets.delete();
    offsets.push_back(start);
    total = start;
    foreach (lengths[k]) begin
      total += lengths[k];
      offsets.push_back(total);
    end
    num_ids = total + $urandom_range(3, 0);
    for (int k = 0; k < bags(); k++) begin
      if ($urandom_range(999) < knobs.malformed_pm && $urandom_range(2) != 0) begin
        if ($urandom_range(1) && offsets[k] > 0)
          offsets[k+1] = offsets[k] - 1 - $urandom_range(offsets[k] - 1);
        else offsets[k+1] = num_ids + 1 + $urandom_range(20);
      end
    end

    // IDs and weights
    if (reused) hot_ids = alloc.last_hot_ids;
    for (int i = hot_ids.size(); i < knobs.hot_count; i++) hot_ids.push_back({$urandom, $urandom});
    alloc.last_tables  = tbl;
    alloc.last_hot_ids = hot_ids;
    ids.delete();
    weights.delete();
    for (int i = 0; i < num_ids; i++) begin
      ids.push_back({$urandom, $urandom});
      weights.push_back(byte'($urandom));
    end
    for (int k = 0; k < bags(); k++) begin
      int f;
      int table_number;
      f = k % features;
      table_number = fmap_table[f];
      if (offsets[k+1] < offsets[k] || offsets[k+1] > num_ids) continue;
      for (int i = offsets[k]; i < offsets[k+1]; i++) begin
        if (table_number < tables) ids[i] = pick_id(tbl[table_number], hot_ids[f%hot_ids.size()]);
        if (i > offsets[k] && $urandom_range(99) < knobs.repeat_pct) begin
          ids[i] = ids[$urandom_range(i-1, offsets[k])];
        end
      end
    end

    // placement of the streams and outputs
    control = 0;
    if ($urandom_range(3) == 0) control = 32'($urandom_range(7, 1)) << 2;
    if (reused) control[3] = $urandom_range(99) < knobs.reuse_keep_pct;
    if (knobs.keep_pct >= 0) control[3] = $urandom_range(99) < knobs.keep_pct;
    proj_cols = 16'($urandom);
    tag = $urandom;
    table_addr = alloc.take(32 * tables, 32);
    fmap_addr = alloc.take(8 * features, 32);
    offsets_addr = alloc.take(4 * offsets.size(), 4);
    ids_addr = alloc.take(8 * num_ids + 8, 8);
    weights_addr = alloc.take(num_ids + 1, knobs.weights_unaligned ? 1 : 32);
    emb_addr = alloc.take(longint'(samples) * stride + 64, 64);
    status_addr = alloc.take(4 * bags() + 4, 32);
    record_addr = alloc.take(32, 32);
    dense_addr = {$urandom, $urandom};
    inter_addr = {$urandom, $urandom};
    proj_addr = {$urandom, $urandom};
    inter_mult = $urandom;
    inter_shift = 8'($urandom);
    if (knobs.packed_pct != 0 && $urandom_range(99) < knobs.packed_pct) pack_ids();
    if (knobs.row1_kinds != 0) draw_row1();
  endfunction

  function void draw_row1();
    int kinds[$];
    for (int kind = 0; kind <= ROW1_FIXED; kind++) if (knobs.row1_kinds[kind]) kinds.push_back(kind);
    case (kinds[$urandom_range(kinds.size() - 1)])
      ROW1_ZERO: row1_offset = 0;
      ROW1_SMALL: row1_offset = $urandom_range(16'hFFFF, 1);
      ROW1_TOP: row1_offset = 32'hFFFF_FFFF - $urandom_range(255);
      ROW1_FIXED: row1_offset = knobs.row1_fixed;
      default: row1_offset = $urandom;
    endcase
    row1_set = 1;
  endfunction

  function bit uses_port1();
    foreach (tbl[t]) if (!tbl[t].bad() && tbl[t].place inside {PLACE_PORT1, PLACE_STRIPED}) return 1;
    return 0;
  endfunction

  // Df of a new feature entry
  function bit [9:0] draw_elems(vd_table table_desc);
    int capacity;
    capacity = table_desc.capacity();
    if (knobs.elems_pct != 0 && capacity > 1 && $urandom_range(99) < knobs.elems_pct)
      return 10'($urandom_range(capacity - 1, 1));
    if (knobs.elems_over_pct != 0 && capacity < 1023 && $urandom_range(99) < knobs.elems_over_pct)
      return 10'($urandom_range(1023, capacity + 1));
    return 0;
  endfunction

  function longint unsigned pick_id(vd_table table_desc, longint unsigned hot_id);
    longint unsigned id;
    if (table_desc.rows == 0) return {$urandom, $urandom};
    if ($urandom_range(99) < knobs.hot_pct) begin
      // A direct table keeps the hot ID in range, so every bag reads the same row
      return table_desc.hashed ? hot_id : hot_id % table_desc.rows;
    end
    if (knobs.zipf_milli != 0) return zipf_id(table_desc);
    if (table_desc.hashed) return {$urandom, $urandom};
    id = {$urandom, $urandom} % table_desc.rows;
    if ($urandom_range(99) < knobs.oor_pct) begin
      case ($urandom_range(
          2
      ))
        0: id = table_desc.rows;
        1: id = table_desc.rows + $urandom_range(100);
        default: id = {$urandom, $urandom} | (64'd1 << 63);
      endcase
    end
    return id;
  endfunction

  // Rank r of a table's Zipf draw is spread over its rows by an odd multiplier and the seed
  function longint unsigned zipf_id(vd_table table_desc);
    longint unsigned span;
    longint unsigned rank;
    span = table_desc.rows < knobs.zipf_rows ? table_desc.rows : knobs.zipf_rows;
    rank = vd_zipf_ranks::get(span, real'(knobs.zipf_milli) / 1000.0).sample() - 1;
    if (table_desc.hashed) return vd_ref::mix64(rank ^ table_desc.seed);
    return (rank * 64'hD6E8_FEB8_6659_FD93 + table_desc.seed) % span;
  endfunction

  // Way masks of the job's tables
  function void assign_masks();
    int owner[CACHE_WAYS];
    if (knobs.mask_mode == MASKS_DISJOINT)
      foreach (owner[way]) owner[way] = $urandom_range(tables - 1);
    foreach (tbl[t]) begin
      case (knobs.mask_mode)
        MASKS_FULL: tbl[t].mask = 4'hF;
        MASKS_RANDOM: tbl[t].mask = 4'($urandom_range(15));
        MASKS_ONE_WAY: tbl[t].mask = 4'(1 << $urandom_range(CACHE_WAYS - 1));
        MASKS_DISJOINT: begin
          tbl[t].mask = 0;
          foreach (owner[way]) if (owner[way] == t) tbl[t].mask[way] = 1;
        end
        MASKS_FIXED: tbl[t].mask = knobs.mask_value;
        default: ;
      endcase
    end
  endfunction

  // PACKED ID STREAM
  // Codes every bag's IDs as delta varints and places the pairs and the stream. A case can
  // call it on a raw job, and replace any bag's range through set_bag_code afterwards.
  function void pack_ids();
    control[JC_PACKED] = 1;
    bag_codes.delete();
    for (int k = 0; k < bags(); k++) begin
      vd_bag_code entry = new();
      bag_codes.push_back(entry);
    end
    for (int k = 0; k < bags(); k++) code_bag(k);
    stream_lead.delete();
    stream_tail.delete();
    repeat ($urandom_range(knobs.stream_lead_max, 0)) stream_lead.push_back(byte'($urandom));
    repeat ($urandom_range(knobs.stream_tail_max, 0)) stream_tail.push_back(byte'($urandom));
    offsets_addr = alloc.take(8 * offsets.size(), 8);
    layout_stream();
  endfunction

  function bit bag_reads_ids(int k);
    if (offsets[k+1] < offsets[k] || offsets[k+1] > num_ids) return 0;
    if (offsets[k+1] - offsets[k] > MAX_BAG) return 0;
    return feature_table_ok(k % features);
  endfunction

  function int draw_length(longint unsigned value);
    int lengths[$];
    int shortest;
    shortest = vd_varint::shortest(value);
    if (knobs.varint_lengths != 0) begin
      for (int n = 1; n <= MAX_VARINT; n++) if (knobs.varint_lengths[n]) lengths.push_back(n);
      return lengths[$urandom_range(lengths.size() - 1)];
    end
    if (knobs.overlong_pct != 0 && $urandom_range(99) < knobs.overlong_pct)
      return $urandom_range(MAX_VARINT, shortest);
    return shortest;
  endfunction

  function bit gap_drawn();
    return knobs.range_gap_pct != 0 && $urandom_range(99) < knobs.range_gap_pct;
  endfunction

  // The range of bag k: its IDs, junk for a bag that reads none, or the step back
  function void code_bag(int k);
    vd_bag_code entry;
    longint unsigned previous;
    if (k > 0 && bag_codes[k-1].back != 0) return;  // coded by the step back before it
    entry = bag_codes[k];
    entry.code.delete();
    entry.sizes.delete();
    entry.back = 0;
    if (offsets[k+1] < offsets[k] || offsets[k+1] > num_ids) begin
      if (gap_drawn()) repeat ($urandom_range(40, 1)) entry.code.push_back(byte'($urandom));
      return;
    end
    if (!bag_reads_ids(k) && gap_drawn()) begin
      repeat ($urandom_range(40, 1)) entry.code.push_back(byte'($urandom));
      return;
    end

    // A step back shares the last varints of bag k - 1 with the start of bag k + 1
    if (knobs.range_back_pct != 0 && k > 0 && k + 1 < bags() &&
        bag_codes[k-1].sizes.size() != 0 && offsets[k+2] > offsets[k+1] &&
        offsets[k+2] <= num_ids && $urandom_range(99) < knobs.range_back_pct) begin
      vd_bag_code earlier;
      int shared;
      earlier = bag_codes[k-1];
      shared = $urandom_range(earlier.sizes.size() < 4 ? earlier.sizes.size() : 4, 1);
      if (shared > offsets[k+2] - offsets[k+1]) shared = offsets[k+2] - offsets[k+1];
      for (int v = earlier.sizes.size() - shared; v < earlier.sizes.size(); v++)
        entry.back += earlier.sizes[v];
      share_prefix(k + 1, earlier, shared);
      return;
    end

    previous = 0;
    for (int i = offsets[k]; i < offsets[k+1]; i++) begin
      int size;
      if (knobs.wide_delta_pct != 0 && $urandom_range(99) < knobs.wide_delta_pct) begin
        longint unsigned delta;
        delta = {$urandom, $urandom};
        delta[62] = !delta[63];
        ids[i] = previous + delta;
      end
      size = entry.code.size();
      vd_varint::append(entry.code, vd_varint::zigzag(ids[i] - previous), draw_length(
                        vd_varint::zigzag(ids[i] - previous)));
      entry.sizes.push_back(entry.code.size() - size);
      previous = ids[i];
    end
  endfunction

  // Bag k starts with the last shared varints of the bag before the step back, whose IDs then
  // restart from 0, and codes the rest of its IDs after them
  function void share_prefix(int k, vd_bag_code earlier, int shared);
    vd_bag_code entry;
    longint unsigned previous;
    int start;
    entry = bag_codes[k];
    entry.code.delete();
    entry.sizes.delete();
    entry.back = 0;
    start = earlier.code.size();
    for (int v = earlier.sizes.size() - 1; v >= earlier.sizes.size() - shared; v--)
      start -= earlier.sizes[v];
    for (int i = start; i < earlier.code.size(); i++) entry.code.push_back(earlier.code[i]);
    for (int v = earlier.sizes.size() - shared; v < earlier.sizes.size(); v++)
      entry.sizes.push_back(earlier.sizes[v]);
    begin
      vd_packed_outcome prefix;
      byte code[];
      byte state[];
      code = new[entry.code.size()];
      state = new[entry.code.size()];
      foreach (code[i]) begin
        code[i]  = entry.code[i];
        state[i] = 1;
      end
      prefix = vd_ref::decode_packed(code, state, shared);
      foreach (prefix.ids[j]) ids[offsets[k]+j] = prefix.ids[j];
      previous = prefix.ids[shared-1];
    end
    for (int i = offsets[k] + shared; i < offsets[k+1]; i++) begin
      int size;
      size = entry.code.size();
      vd_varint::append(entry.code, vd_varint::zigzag(ids[i] - previous), draw_length(
                        vd_varint::zigzag(ids[i] - previous)));
      entry.sizes.push_back(entry.code.size() - size);
      previous = ids[i];
    end
  endfunction

  // Byte offsets and stream from the ranges, b[k+1] = b[k] + size - back. The stream keeps
  // its address unless it outgrows its room.
  function void layout_stream();
    int position;
    byte_offsets.delete();
    id_stream.delete();
    foreach (stream_lead[i]) id_stream.push_back(stream_lead[i]);
    position = stream_lead.size();
    foreach (bag_codes[k]) begin
      byte_offsets.push_back(position);
      foreach (bag_codes[k].code[i]) begin
        if (position + i < id_stream.size()) id_stream[position+i] = bag_codes[k].code[i];
        else id_stream.push_back(bag_codes[k].code[i]);
      end
      position += bag_codes[k].code.size() - bag_codes[k].back;
      if (position < 0) position = 0;
    end
    byte_offsets.push_back(position);
    foreach (stream_tail[i]) id_stream.push_back(stream_tail[i]);
    id_bytes = id_stream.size();
    if (id_stream.size() + 64 > ids_room) begin
      ids_room = 2 * id_stream.size() + 256;
      ids_addr = alloc.take(ids_room, 1);
    end
    decoded.delete();
  endfunction

  // Replace bag k's range with raw bytes, for malformed bags
  function void set_bag_code(int k, byte code[$], int back = 0);
    bag_codes[k].code = code;
    bag_codes[k].sizes.delete();
    bag_codes[k].back = back;
    layout_stream();
  endfunction

  function bit is_packed();
    return control[JC_PACKED];
  endfunction

  function int range_start(int k);
    return byte_offsets[k];
  endfunction

  // The range of bag k as it stands in the stream, bytes past the stream reading as 0
  function void range_bytes(int k, output byte code[]);
    longint length;
    length = longint'(byte_offsets[k+1]) - longint'(byte_offsets[k]);
    if (length < 0) length = 0;
    code = new[length];
    foreach (code[i]) begin
      longint position;
      position = longint'(byte_offsets[k]) + i;
      code[i] = position < id_stream.size() ? id_stream[position] : 8'd0;
    end
  endfunction

  // Validation of a packed bag's pairs and byte length, the table aside: the cause, or -1
  function int packed_bounds(int k);
    longint count;
    longint length;
    if (offsets[k+1] < offsets[k] || byte_offsets[k+1] < byte_offsets[k] ||
        offsets[k+1] > num_ids || byte_offsets[k+1] > id_bytes)
      return CAUSE_BAD_OFFSETS;
    count = offsets[k+1] - offsets[k];
    if (count > MAX_BAG) return CAUSE_BAD_LEN;
    length = byte_offsets[k+1] - byte_offsets[k];
    if (length < count || length > MAX_VARINT * count) return CAUSE_BAD_IDS;
    return -1;
  endfunction

  // Bag k decoded from its bytes alone, for the rows it may ask for
  function vd_packed_outcome decode_bag(int k);
    byte code[];
    byte state[];
    if (decoded.exists(k)) return decoded[k];
    range_bytes(k, code);
    state = new[code.size()];
    foreach (state[i]) state[i] = 1;
    decoded[k] = vd_ref::decode_packed(code, state, offsets[k+1] - offsets[k]);
    return decoded[k];
  endfunction

  // IDs the items of a validated bag carry when no beat fails: the ID array of a raw job, and
  // the items before any malformation in a packed one
  function void bag_ids(int k, output longint unsigned list[$]);
    list.delete();
    if (is_packed()) begin
      vd_packed_outcome outcome;
      outcome = decode_bag(k);
      list = outcome.ids;
      return;
    end
    for (int i = offsets[k]; i < offsets[k+1]; i++) list.push_back(ids[i]);
  endfunction

  // Bounds of a bag pass validation (the table aside)
  function bit bounds_ok(int k);
    if (is_packed()) return packed_bounds(k) < 0;
    return offsets[k+1] >= offsets[k] && offsets[k+1] <= num_ids &&
        offsets[k+1] - offsets[k] <= MAX_BAG;
  endfunction

  // DESCRIPTOR RULES
  function bit feature_bad(int f);
    return fmap_beats[f] < 1 || fmap_beats[f] > 8 || fmap_offset[f][5:0] != 0 ||
        longint'(fmap_offset[f]) + 64 * fmap_beats[f] > longint'(stride);
  endfunction

  function bit desc_bad();
    if (control[31:6] != 0) return 1;
    if (samples < 1 || samples > 65535) return 1;
    if (features < 1 || features > 64 || tables < 1 || tables > 64) return 1;
    if (stride == 0 || stride[5:0] != 0) return 1;
    if (table_addr[4:0] != 0 || fmap_addr[4:0] != 0 || offsets_addr[1:0] != 0) return 1;
    if (is_packed() && offsets_addr[2:0] != 0) return 1;
    if ((!is_packed() && ids_addr[2:0] != 0) || emb_addr[5:0] != 0 || status_addr[4:0] != 0) return 1;
    if (record_addr[4:0] != 0) return 1;
    for (int f = 0; f < features; f++) if (feature_bad(f)) return 1;
    return inter_bad();
  endfunction

  function bit inter_bad();
    if (control[JC_PROJECT] && !control[JC_INTERACT]) return 1;
    if (control[JC_INTERACT]) begin
      if (features + 1 > MAX_INTER_ROWS || inter_shift > 31) return 1;
      if (dense_addr[5:0] != 0 || inter_addr[4:0] != 0) return 1;
    end
    if (control[JC_PROJECT]) begin
      if (proj_cols < 1 || proj_cols > MAX_PROJ_COLS || proj_addr[5:0] != 0) return 1;
      if (64 * r0() * proj_cols > MAX_WEIGHT_BYTES) return 1;
    end
    return 0;
  endfunction

  // Break one descriptor or feature map rule, keeping the record address usable
  function string break_rule(int rule);
    case (rule % 15)
      0: begin
        control[6+$urandom_range(25)] = 1;
        return "control reserved bit";
      end
      1: begin
        control[JC_PROJECT]  = 1;
        control[JC_INTERACT] = 0;
        return "projection without interaction";
      end
      2: begin
        samples = 0;
        return "zero samples";
      end
      3: begin
        samples = 65536 + $urandom_range(1000);
        return "too many samples";
      end
      4: begin
        features = 0;
        return "zero features";
      end
      5: begin
        tables = 0;
        return "zero tables";
      end
      6: begin
        tables = 65 + $urandom_range(190);
        return "too many tables";
      end
      7: begin
        stride = stride + 32;
        return "stride not a multiple of 64";
      end
      8: begin
        stride = 0;
        return "zero stride";
      end
      9: begin
        case ($urandom_range(
            5
        ))
          0: table_addr += 16;
          1: fmap_addr += 8;
          2: offsets_addr += 2;
          3: if (is_packed()) offsets_addr += 4;
            else ids_addr += 4;
          4: emb_addr += 32;
          default: status_addr += 4;
        endcase
        return "misaligned address";
      end
      10: begin
        fmap_beats[$urandom_range(features-1)] = $urandom_range(1) ? 0 : 4'($urandom_range(15, 9));
        return "feature beats out of range";
      end
      11: begin
        int f = $urandom_range(features - 1);
        fmap_offset[f] += 32;
        return "feature offset not a multiple of 64";
      end
      12: begin
        int f = $urandom_range(features - 1);
        fmap_offset[f] = stride - 64 * fmap_beats[f] + 64;
        return "feature beyond the stride";
      end
      13: begin
        record_addr += 4 * $urandom_range(7, 1);
        return "record address not 32-byte aligned";
      end
      default: begin
        features = 65 + $urandom_range(100);
        return "too many features";
      end
    endcase
  endfunction

  function void pack_desc(output byte data[128]);
    foreach (data[i]) data[i] = 0;
    put32(data, 'h00, control);
    put32(data, 'h04, samples);
    data['h08] = features;
    data['h09] = tables;
    put32(data, 'h0C, stride);
    put64(data, 'h10, table_addr);
    put64(data, 'h18, fmap_addr);
    put64(data, 'h20, offsets_addr);
    put64(data, 'h28, ids_addr);
    put64(data, 'h30, weights_addr);
    put32(data, 'h38, num_ids);
    put32(data, 'h3C, is_packed() ? id_bytes : $urandom);  // reserved in a raw job
    put64(data, 'h40, emb_addr);
    put64(data, 'h48, status_addr);
    put64(data, 'h50, record_addr);
    put64(data, 'h58, dense_addr);
    put64(data, 'h60, inter_addr);
    put64(data, 'h68, proj_addr);
    put32(data, 'h70, inter_mult);
    data['h74] = inter_shift;
    data['h75] = 8'($urandom);
    data['h76] = 8'($urandom);
    data['h77] = 8'($urandom);
    put32(data, 'h78, tag);
    // A job without an offset of its own takes the random word that release 1.2 wrote there
    if (!row1_set) row1_offset = $urandom;
    put32(data, 'h7C, row1_offset);
    data['h0A] = proj_cols[7:0];
    data['h0B] = proj_cols[15:8];
  endfunction

  static function void put32(inout byte data[128], input int offset, input bit [31:0] value);
    for (int i = 0; i < 4; i++) data[offset+i] = value[8*i+:8];
  endfunction

  static function void put64(inout byte data[128], input int offset, input bit [63:0] value);
    for (int i = 0; i < 8; i++) data[offset+i] = value[8*i+:8];
  endfunction

  function string describe();
    string text;
    text = $sformatf(
        "job %0d: B %0d F %0d T %0d S %0d N %0d tag 0x%0h",
        index,
        samples,
        features,
        tables,
        stride,
        num_ids,
        tag
    );
    if (is_packed()) text = {text, $sformatf(" packed L %0d at 0x%0h", id_bytes, ids_addr)};
    if (uses_port1()) text = {text, $sformatf(" row1_offset 0x%0h", row1_offset)};
    return text;
  endfunction
endclass
