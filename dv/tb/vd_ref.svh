// REFERENCE ARITHMETIC
class vd_ref;
  static longint unsigned row_salt = ROW_SALT;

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

  // ROW MEMORY CONTENT
  static function byte row_byte(longint unsigned address);
    longint unsigned word;
    word = mix64((address >> 3) ^ row_salt);
    return byte'(word >> (8 * address[2:0]));
  endfunction

  static function bit [511:0] row_beat(longint unsigned address);
    bit [511:0] beat;
    for (int word = 0; word < 8; word++) begin
      beat[64*word+:64] = mix64(((address >> 3) + word) ^ row_salt);
    end
    return beat;
  endfunction

  static function void row_bytes(input longint unsigned address, input int beats,
                                 output byte row[]);
    bit [511:0] beat;
    row = new[64 * beats];
    for (int b = 0; b < beats; b++) begin
      beat = row_beat(address + 64 * b);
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
