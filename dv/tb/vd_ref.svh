// Row-wise table region and how its rows' headers are drawn
class vd_header_area;
  int beats;
  longint unsigned bases[$];
  longint unsigned limit;  // end of the rows on port 1, whose areas are kept in a list
  int nonfinite_pm;  // per mille of rows with a non-finite scale or bias
  int class_mask = 1 << HDR_RANGE;
endclass

// Decode outcome of one packed range: the items before the first event carry their IDs, and
// the event flags its item and every later one
class vd_packed_outcome;
  longint unsigned ids[$];
  int sizes[$];  // byte length of each decoded varint
  int flagged = -1;  // first flagged item, -1 when every item is issued
  int cause;  // CAUSE_FETCH or CAUSE_BAD_IDS
  int kind = EVENT_NONE;
  int at = -1;  // byte of the event in the range
endclass

// REFERENCE ARITHMETIC
class vd_ref;
  static longint unsigned row_salt = ROW_SALT;
  static vd_header_area header_areas[longint unsigned];  // by table region (address bits 63:42)
  static vd_header_area port1_areas[$];
  static bit [31:0] header_pin[longint unsigned];  // row address to a header set by a case
  static bit [511:0] beat_pin[longint unsigned];  // beat address to its whole content
  static longint clamped_high;  // terms clamped by each clamp, for coverage
  static longint clamped_low;
  static longint clamped_weighted;

  static function longint unsigned mix64(longint unsigned value);
    longint unsigned z;
    z = value;
    z = z ^ (z >> 30);
    z = z * 64'hBF58476D1CE4E5B9;
    z = z ^ (z >> 27);
    z = z * 64'h94D049BB133111EB;
    z = z ^ (z >> 31);
    return z;
  endfunction

  // Row of an ID in a hashed table
  static function longint unsigned hash_row(longint unsigned id, longint unsigned seed,
                                            longint unsigned rows);
    longint unsigned z;
    bit [127:0] product;
    z = mix64(id ^ seed);
    product = {64'd0, z} * {64'd0, rows};
    return product[127:64];
  endfunction

  // Saturating rounding doubling high multiply
  static function int srdhm(int a, int b);
    longint product;
    longint nudge;
    longint quotient;
    if (a == INT_MIN && b == INT_MIN) return INT_MAX;
    product = longint'(a) * longint'(b);
    nudge = (product >= 0) ? (64'sd1 <<< 30) : (64'sd1 - (64'sd1 <<< 30));
    quotient = (product + nudge) / (64'sd1 <<< 31);
    return int'(quotient);
  endfunction

  // Rounding right shift, half away from zero
  static function int rdiv(int x, int exponent);
    longint mask;
    longint remainder;
    longint threshold;
    mask = (64'sd1 <<< exponent) - 1;
    remainder = longint'(x) & mask;
    threshold = (mask >>> 1) + ((x < 0) ? 1 : 0);
    return (x >>> exponent) + ((remainder > threshold) ? 1 : 0);
  endfunction

  static function int recip(int count);
    longint quotient;
    quotient = ((64'sd1 <<< 31) + longint'(count / 2)) / longint'(count);
    if (quotient > longint'(INT_MAX)) quotient = longint'(INT_MAX);
    return int'(quotient);
  endfunction

  static function int mult_effective(int mode, int mult, int count);
    if (mode == MODE_MEAN && count > 0) return srdhm(mult, recip(count));
    return mult;
  endfunction

  // One lane through srdhm, the shift and the clamp
  static function void requant_lane(input int acc, input int mult_eff, input int shift,
                                    output byte out, output bit saturated);
    int value;
    value = rdiv(srdhm(acc, mult_eff), shift);
    saturated = (value > 127) || (value < -128);
    if (value > 127) value = 127;
    if (value < -128) value = -128;
    out = byte'(value);
  endfunction

  // Lane accumulation of one contribution
  static function void accumulate(input int mode, input byte row[], input byte weight,
                                  input bit first, inout int acc[]);
    foreach (acc[lane]) begin
      case (mode)
        MODE_WEIGHTED: acc[lane] += int'(row[lane]) * int'(weight);
        MODE_MAX: begin
          if (first || int'(row[lane]) > acc[lane]) acc[lane] = int'(row[lane]);
        end
        default: acc[lane] += int'(row[lane]);
      endcase
    end
  endfunction

  static function void requant(input int acc[], input int mode, input int mult, input int shift,
                               input int count, output byte out[], output int saturated);
    int mult_eff;
    bit lane_saturated;
    mult_eff = mult_effective(mode, mult, count);
    out = new[acc.size()];
    saturated = 0;
    foreach (acc[lane]) begin
      requant_lane(acc[lane], mult_eff, shift, out[lane], lane_saturated);
      saturated += lane_saturated;
    end
  endfunction

  // ROW FORMATS
  static function int positions(int format, int beats);
    return 64 * beats * (format[0] ? 2 : 1);
  endfunction

  static function int header_positions(int format);
    case (format)
      FMT_INT8_RW: return 4;
      FMT_INT4_RW: return 8;
      default: return 0;
    endcase
  endfunction

  static function int capacity(int format, int beats);
    return positions(format, beats) - header_positions(format);
  endfunction

  static function bit [31:0] row_header(byte row[]);
    return {row[3], row[2], row[1], row[0]};
  endfunction

  static function bit fp16_finite(bit [15:0] half);
    return half[14:10] != 5'h1F;
  endfunction

  static function bit header_finite(bit [31:0] header);
    return fp16_finite(header[15:0]) && fp16_finite(header[31:16]);
  endfunction

  // A row-wise row read with a NaN or infinite scale or bias gives ROW_QPARAM and pools nothing
  static function bit row_flagged(int format, byte row[]);
    return format[1] && row.size() >= 4 && !header_finite(row_header(row));
  endfunction

  // FP16 to signed fixed point with F + 8 fraction bits, rounded half away from zero
  static function int fixed_point(bit [15:0] half, int frac);
    longint mantissa;
    longint magnitude;
    int exponent;
    int k;
    if (half[14:10] == 0) begin
      mantissa = longint'(half[9:0]);
      exponent = -24;
    end else begin
      mantissa = longint'(half[9:0]) + 1024;
      exponent = int'(half[14:10]) - 25;
    end
    k = exponent + frac + DQ_GUARD;
    if (k >= 0) magnitude = mantissa <<< k;
    else magnitude = (mantissa + (64'sd1 <<< (-k - 1))) >>> (-k);
    if (magnitude > longint'(INT_MAX)) magnitude = longint'(INT_MAX);
    return int'(half[15] ? -magnitude : magnitude);
  endfunction

  // Rounding shift by the guard bits, half away from zero
  static function longint rdiv_guard(longint value);
    return (value + 128 - (value < 0 ? 1 : 0)) >>> DQ_GUARD;
  endfunction

  static function int clamp_term(input longint value, inout bit clamped);
    if (value > TERM_MAX) begin
      clamped = 1;
      return TERM_MAX;
    end
    if (value < TERM_MIN) begin
      clamped = 1;
      return TERM_MIN;
    end
    return int'(value);
  endfunction

  static function int dequant_term(input int q, input int scale_fx, input int bias_fx,
                                   input int mode, input byte weight, output bit clamped);
    int term;
    bit weighted;
    clamped = 0;
    term = clamp_term(rdiv_guard(longint'(q) * scale_fx + bias_fx), clamped);
    if (clamped && term > 0) clamped_high++;
    if (clamped && term < 0) clamped_low++;
    if (mode == MODE_WEIGHTED) begin
      weighted = 0;
      term = clamp_term(longint'(term) * int'(weight), weighted);
      clamped_weighted += weighted;
      clamped |= weighted;
    end
    return term;
  endfunction

  // Terms of one row at each of count accumulator positions, and how many were clamped. An
  // empty row is a zero row, whose terms are 0 in every format.
  static function void row_terms(input int format, input int frac, input int mode,
                                 input byte row[], input byte weight, input int count,
                                 output int terms[], output int clamps);
    int scale_fx;
    int bias_fx;
    int first_element;
    bit [31:0] header;
    terms = new[count];
    clamps = 0;
    foreach (terms[p]) terms[p] = 0;
    if (row.size() == 0) return;
    first_element = header_positions(format);
    if (format[1]) begin
      header   = row_header(row);
      scale_fx = fixed_point(header[15:0], frac);
      bias_fx  = fixed_point(header[31:16], frac);
    end
    for (int p = first_element; p < count; p++) begin
      int q;
      bit clamped;
      if (format[0]) begin
        bit [7:0] pair;
        bit [3:0] nibble;
        pair = row[p>>1];
        nibble = p[0] ? pair[7:4] : pair[3:0];
        q = int'(nibble) - (nibble[3] ? 16 : 0);
      end else q = int'(row[p]);
      if (format[1]) begin
        terms[p] = dequant_term(q, scale_fx, bias_fx, mode, weight, clamped);
        clamps += clamped;
      end else terms[p] = (mode == MODE_WEIGHTED) ? q * int'(weight) : q;
    end
  endfunction

  static function void pool_terms(input int mode, input int terms[], input bit first,
                                  inout int acc[]);
    foreach (acc[p]) begin
      if (mode == MODE_MAX) begin
        if (first || terms[p] > acc[p]) acc[p] = terms[p];
      end else acc[p] += terms[p];
    end
  endfunction

  // One contribution in any format, returning its clamped terms. INT8 keeps the path of
  // release 1.0.
  static function int accumulate_row(input int format, input int frac, input int mode,
                                     input byte row[], input byte weight, input bit first,
                                     inout int acc[]);
    int terms[];
    int clamps;
    if (format == FMT_INT8 && row.size() == acc.size()) begin
      accumulate(mode, row, weight, first, acc);
      return 0;
    end
    row_terms(format, frac, mode, row, weight, acc.size(), terms, clamps);
    pool_terms(mode, terms, first, acc);
    return clamps;
  endfunction

  // Accumulator words in output element order, 0 at and above Df (0 means the capacity)
  static function void readout(input int acc[], input int format, input int elems,
                               output int lanes[]);
    int first_element;
    int count;
    first_element = header_positions(format);
    count = (elems == 0) ? acc.size() - first_element : elems;
    lanes = new[acc.size()];
    foreach (lanes[e]) begin
      lanes[e] = (e < count && e + first_element < acc.size()) ? acc[e+first_element] : 0;
    end
  endfunction

  // PACKED ID STREAMS
  // Decodes a range in byte order. state holds each byte's beat: 2 for an error response,
  // anything else for data. The first event decides the rest, and nothing after it is
  // examined.
  static function vd_packed_outcome decode_packed(byte code[], byte state[], int count);
    vd_packed_outcome outcome = new();
    longint unsigned value;
    longint unsigned previous;
    int position;
    int length;
    value = 0;
    previous = 0;
    length = 0;
    position = 0;
    while (1) begin
      bit [7:0] data;
      if (outcome.ids.size() == count) begin
        if (position < code.size()) begin
          outcome.flagged = count - 1;
          outcome.at = position;
          if (state[position] == 2) begin
            outcome.cause = CAUSE_FETCH;
            outcome.kind  = EVENT_ERROR_BEAT;
          end else begin
            outcome.cause = CAUSE_BAD_IDS;
            outcome.kind  = EVENT_LEFTOVER;
          end
        end
        return outcome;
      end
      if (position == code.size()) begin
        outcome.flagged = outcome.ids.size();
        outcome.cause = CAUSE_BAD_IDS;
        outcome.kind = length != 0 ? EVENT_CUT_INSIDE : EVENT_MISSING;
        outcome.at = position;
        return outcome;
      end
      if (state[position] == 2) begin
        outcome.flagged = outcome.ids.size();
        outcome.cause = CAUSE_FETCH;
        outcome.kind = EVENT_ERROR_BEAT;
        outcome.at = position;
        return outcome;
      end
      data = code[position];
      length++;
      if (length == MAX_VARINT && data > 8'h01) begin
        outcome.flagged = outcome.ids.size();
        outcome.cause = CAUSE_BAD_IDS;
        outcome.kind = data[7] ? EVENT_ELEVEN : EVENT_TENTH;
        outcome.at = position;
        return outcome;
      end
      value |= longint'(data[6:0]) << (7 * (length - 1));
      position++;
      if (!data[7]) begin
        previous = previous + ((value >> 1) ^ (value[0] ? 64'hFFFF_FFFF_FFFF_FFFF : 64'd0));
        outcome.ids.push_back(previous);
        outcome.sizes.push_back(length);
        value  = 0;
        length = 0;
      end
    end
  endfunction

  // ROW-WISE HEADERS IN ROW MEMORY
  // Each row of a row-wise table gets a header drawn from its address and its table's classes,
  // because random bytes would make one header in 32 non-finite. Memory and model read the same
  // function, so a pinned or drawn header is known to both.
  static function void note_rowwise(longint unsigned base, int beats, int nonfinite_pm,
                                    int class_mask);
    vd_header_area area;
    if (!header_areas.exists(base >> 42)) begin
      area = new();
      header_areas[base>>42] = area;
    end
    area = header_areas[base>>42];
    area.beats = beats;
    area.nonfinite_pm = nonfinite_pm;
    area.class_mask = class_mask;
    foreach (area.bases[b]) if (area.bases[b] == base) return;
    area.bases.push_back(base);
  endfunction

  // The port-1 rows of a table start at base and end at limit. The port-1 offset can move them
  // across a region boundary, so they are found by their bounds.
  static function void note_rowwise_port1(longint unsigned base, longint unsigned limit, int beats,
                                          int nonfinite_pm, int class_mask);
    vd_header_area area;
    foreach (port1_areas[a]) begin
      if (port1_areas[a].bases[0] == base && port1_areas[a].beats == beats) begin
        area = port1_areas[a];
        if (limit > area.limit) area.limit = limit;
        area.nonfinite_pm = nonfinite_pm;
        area.class_mask = class_mask;
        return;
      end
    end
    area = new();
    area.bases.push_back(base);
    area.limit = limit;
    area.beats = beats;
    area.nonfinite_pm = nonfinite_pm;
    area.class_mask = class_mask;
    port1_areas.push_back(area);
  endfunction

  static function bit [15:0] fp16_bits(bit negative, int exponent, bit [9:0] mantissa);
    return {negative, 5'(exponent), mantissa};
  endfunction

  static function bit [31:0] drawn_header(longint unsigned address, vd_header_area area);
    longint unsigned draw;
    bit [15:0] scale;
    bit [15:0] bias;
    bit [15:0] special;
    int classes[$];
    draw  = mix64(address ^ HEADER_SALT ^ row_salt);
    scale = fp16_bits(0, 8 + draw[2:0], draw[12:3]);
    bias  = fp16_bits(draw[13], 9 + draw[16:14], draw[26:17]);
    for (int c = 0; c < NUM_HDR_CLASSES; c++) if (area.class_mask[c]) classes.push_back(c);
    if (classes.size() != 0) begin
      case (classes[draw[35:28] % classes.size()])
        HDR_ZERO: special = {draw[36], 15'd0};
        HDR_NEGATIVE: begin
          scale[15] = 1;
          bias[15]  = 1;
        end
        HDR_SUBNORMAL: special = fp16_bits(draw[36], 0, draw[46:37] | 10'd1);
        HDR_LARGEST: special = {draw[36], FP16_LARGEST[14:0]};
        HDR_ANY: begin
          scale = fp16_bits(draw[36], draw[41:37] % 31, draw[51:42]);
          bias  = fp16_bits(draw[52], draw[57:53] % 31, draw[49:40]);
        end
        default: ;
      endcase
      if (classes[draw[35:28] % classes.size()] inside {HDR_ZERO, HDR_SUBNORMAL, HDR_LARGEST}) begin
        if (draw[59]) scale = special;
        else bias = special;
      end
    end
    if (draw[63:54] % 1000 < area.nonfinite_pm) begin
      case (draw[27] + 2 * draw[48])
        0: special = FP16_NAN | 16'(draw[57:49]);
        1: special = FP16_INF;
        2: special = FP16_INF | 16'h8000;
        default: special = FP16_NAN | 16'h8000 | 16'(draw[57:49]);
      endcase
      case (draw[61:60])
        0: scale = special;
        1: bias = special;
        default: begin
          scale = special;
          bias  = draw[62] ? FP16_INF : special;
        end
      endcase
    end
    return {bias, scale};
  endfunction

  static function void apply_header(longint unsigned address, inout bit [511:0] beat);
    vd_header_area area;
    if (beat_pin.exists(address)) beat = beat_pin[address];
    if (header_pin.exists(address)) begin
      beat[31:0] = header_pin[address];
      return;
    end
    if (beat_pin.exists(address) || !header_areas.exists(address >> 42)) return;
    area = header_areas[address>>42];
    foreach (area.bases[b]) begin
      if (address >= area.bases[b] && (address - area.bases[b]) % (64 * area.beats) == 0) begin
        beat[31:0] = drawn_header(address, area);
        return;
      end
    end
  endfunction

  static function void apply_port1_header(longint unsigned address, inout bit [511:0] beat);
    foreach (port1_areas[a]) begin
      vd_header_area area = port1_areas[a];
      if (address >= area.bases[0] && address < area.limit &&
          (address - area.bases[0]) % (64 * area.beats) == 0) begin
        beat[31:0] = drawn_header(address ^ PORT1_SALT, area);
        return;
      end
    end
  endfunction

  // ROW MEMORY CONTENT
  // Each port is a memory of its own, so the same address holds other data on port 1. Pins
  // apply to port 0 alone.
  static function byte row_byte(longint unsigned address);
    longint unsigned word;
    word = mix64((address >> 3) ^ row_salt);
    return byte'(word >> (8 * address[2:0]));
  endfunction

  static function bit [511:0] row_beat(longint unsigned address, int port = 0);
    bit [511:0] beat;
    longint unsigned salt;
    salt = (port != 0) ? row_salt ^ PORT1_SALT : row_salt;
    for (int word = 0; word < 8; word++) begin
      beat[64*word+:64] = mix64(((address >> 3) + word) ^ salt);
    end
    if (port != 0) begin
      if (port1_areas.size() != 0) apply_port1_header(address, beat);
    end else if (header_areas.size() != 0 || header_pin.size() != 0 || beat_pin.size() != 0) begin
      apply_header(address, beat);
    end
    return beat;
  endfunction

  static function void row_bytes(input longint unsigned address, input int beats,
                                 output byte row[], input int port = 0);
    bit [511:0] beat;
    row = new[64 * beats];
    for (int b = 0; b < beats; b++) begin
      beat = row_beat(address + 64 * b, port);
      for (int lane = 0; lane < 64; lane++) row[64*b+lane] = byte'(beat[8*lane+:8]);
    end
  endfunction

  // Unwritten memory of the 256-bit port
  static function bit [255:0] canary_block(longint unsigned block);
    bit [255:0] value;
    for (int word = 0; word < 4; word++)
    value[64*word+:64] = mix64(((block << 2) | longint'(word)) ^ CANARY_SALT);
    return value;
  endfunction
endclass
