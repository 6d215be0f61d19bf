// CACHE COUNTERS
localparam bit [11:0] REG_CNT_CACHE_MISS = 12'h064;
localparam bit [11:0] REG_CNT_CACHE_FILL = 12'h068;
localparam bit [11:0] REG_CNT_CACHE_EVICT = 12'h06C;
localparam bit [11:0] REG_CNT_CACHE_FLUSH = 12'h070;

// CACHE GEOMETRY
localparam int CACHE_WAYS = 4;
localparam longint unsigned SET_HASH_MULT = 64'h9E37_79B9_7F4A_7C15;

// TABLE MASK MODES
localparam int MASKS_OFF = 0;
localparam int MASKS_FULL = 1;
localparam int MASKS_RANDOM = 2;
localparam int MASKS_ONE_WAY = 3;
localparam int MASKS_DISJOINT = 4;
localparam int MASKS_FIXED = 5;

class vd_cache_ref;
  static function int ways_beats(int cache_kb);
    return cache_kb * 1024 / (CACHE_WAYS * 64);
  endfunction

  static function int sets(int cache_kb, int line_beats);
    if (cache_kb == 0 || line_beats == 0) return 0;
    return ways_beats(cache_kb) / line_beats;
  endfunction

  static function int set_of(int cache_kb, int line_beats, int table_number, longint unsigned row);
    longint unsigned h;
    longint unsigned product;
    h = ((longint'(table_number) << 32) | (row & 64'hFFFF_FFFF)) * SET_HASH_MULT;
    product = (h >> 32) * longint'(sets(cache_kb, line_beats));
    return int'(product >> 32);
  endfunction
endclass

// Zipf ranks 1 to n by rejection-inversion (Hoermann and Derflinger), O(1) per draw.
// Draws come from $urandom, so a seed gives the same ranks in every simulator.
class vd_zipf_ranks;
  longint n;
  real exponent;
  real integral_x1;
  real integral_n;
  real squeeze;
  static vd_zipf_ranks cache[string];

  function new(longint n, real exponent);
    this.n = n;
    this.exponent = exponent;
    integral_x1 = h_integral(1.5) - 1.0;
    integral_n = h_integral(real'(n) + 0.5);
    squeeze = 2.0 - h_integral_inverse(h_integral(2.5) - h(2.0));
  endfunction

  static function vd_zipf_ranks get(longint n, real exponent);
    string key;
    key = $sformatf("%0d/%0f", n, exponent);
    if (!cache.exists(key)) cache[key] = new(n, exponent);
    return cache[key];
  endfunction

  static function real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  // (ln(1 + x)) / x and (exp(x) - 1) / x, with series near zero
  static function real helper1(real x);
    if (x > 1e-8 || x < -1e-8) return $ln(1.0 + x) / x;
    return 1.0 - x * (0.5 - x * (1.0 / 3.0 - 0.25 * x));
  endfunction

  static function real helper2(real x);
    if (x > 1e-8 || x < -1e-8) return ($exp(x) - 1.0) / x;
    return 1.0 + x * 0.5 * (1.0 + x * (1.0 / 3.0) * (1.0 + 0.25 * x));
  endfunction

  function real h(real x);
    return $exp(-exponent * $ln(x));
  endfunction

  function real h_integral(real x);
    real log_x;
    log_x = $ln(x);
    return helper2((1.0 - exponent) * log_x) * log_x;
  endfunction

  function real h_integral_inverse(real x);
    real t;
    t = x * (1.0 - exponent);
    if (t < -1.0) t = -1.0;
    return $exp(helper1(t) * x);
  endfunction

  function longint sample ();
    forever begin
      real u;
      real x;
      longint k;
      u = integral_n + uniform() * (integral_x1 - integral_n);
      x = h_integral_inverse(u);
      k = longint'($floor(x + 0.5));
      if (k < 1) k = 1;
      else if (k > n) k = n;
      if (real'(k) - x <= squeeze || u >= h_integral(real'(k) + 0.5) - h(real'(k))) return k;
    end
  endfunction
endclass
