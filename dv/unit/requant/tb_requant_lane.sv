// Unit testbench for one requantizer lane.
`include "vd_defines.vh"

module tb_requant_lane;

  localparam int RANDOM_VECTORS = 200000;
  localparam longint Q31_ONE = 64'sd1 <<< 31;
  localparam int INT32_MIN = 32'h8000_0000;
  localparam int INT32_MAX = 32'h7fff_ffff;

  // DUT SIGNALS
  logic        clk;
  logic [31:0] acc;
  logic [31:0] mult;
  logic [ 4:0] shift;
  wire  [ 7:0] q;
  wire         sat;

  vd_requant_lane dut (
      .clk  (clk),
      .acc  (acc),
      .mult (mult),
      .shift(shift),
      .q    (q),
      .sat  (sat)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // REFERENCE ARITHMETIC
  function automatic int srdhm(int a, int b);
    longint product;
    longint nudge;
    if (a == INT32_MIN && b == INT32_MIN) return INT32_MAX;
    product = longint'(a) * longint'(b);
    nudge   = (product >= 0) ? (64'sd1 <<< 30) : (64'sd1 - (64'sd1 <<< 30));
    return int'((product + nudge) / Q31_ONE);
  endfunction

  function automatic longint rdiv(int x, int e);
    longint mask;
    longint rem;
    longint threshold;
    mask = (64'sd1 <<< e) - 1;
    rem = longint'(x) & mask;
    threshold = (mask >>> 1) + ((x < 0) ? 1 : 0);
    return longint'(x >>> e) + ((rem > threshold) ? 1 : 0);
  endfunction

  typedef struct {
    int  acc;
    int  mult;
    int  shift;
    byte q;
    bit  sat;
  } vector_t;

  function automatic vector_t expect_of(int a, int m, int e);
    vector_t vector;
    longint  value;
    vector.acc = a;
    vector.mult = m;
    vector.shift = e;
    value = rdiv(srdhm(a, m), e);
    vector.sat = (value > 127) || (value < -128);
    vector.q = (value > 127) ? 8'sd127 : ((value < -128) ? -8'sd128 : byte'(value));
    return vector;
  endfunction

  // STIMULUS
  // One vector a cycle. The lane has no valid, so each result is matched to
  // the vector driven exactly `VD_RQL_LAT cycles earlier.
  vector_t sent          [$];
  int      errors = 0;
  int      checks = 0;
  int      saturated = 0;
  int      cycle = 0;

  task automatic drive(int a, int m, int e);
    @(negedge clk);
    acc   = a;
    mult  = m;
    shift = e[4:0];
    sent.push_back(expect_of(a, m, e));
  endtask

  always @(posedge clk) begin
    vector_t vector;
    cycle <= cycle + 1;
    if (sent.size() > `VD_RQL_LAT) begin
      vector = sent.pop_front();
      checks++;
      if (q !== vector.q || sat !== vector.sat) begin
        errors++;
        if (errors <= 10) begin
          $error("acc %0d mult %0d shift %0d: got q %0d sat %0d, expected q %0d sat %0d",
                 vector.acc, vector.mult, vector.shift, $signed(q), sat, vector.q, vector.sat);
        end
      end
      if (vector.sat) saturated++;
    end
  end

  // Values near the rounding and clamping edges: a multiplier close to one
  // leaves acc almost unchanged, so acc picks the rounded value directly.
  function automatic int edge_acc(int e);
    int target;
    int offset;
    target = $urandom_range(300) - 150;
    offset = (e == 0) ? 0 : ((1 << (e - 1)) + $urandom_range(2) - 1);
    if ($urandom_range(1)) offset = -offset;
    return (target <<< e) + offset;
  endfunction

  int corners[] = '{
      INT32_MIN,
      INT32_MIN + 1,
      -65536,
      -32769,
      -32768,
      -2,
      -1,
      0,
      1,
      2,
      32767,
      32768,
      65535,
      65536,
      INT32_MAX - 1,
      INT32_MAX,
      32'h4000_0000,
      32'hc000_0000
  };

  initial begin
    acc   = '0;
    mult  = '0;
    shift = '0;

    // corner operands at every shift
    foreach (corners[i]) begin
      foreach (corners[j]) begin
        for (int e = 0; e < 32; e++) begin
          drive(corners[i], corners[j], e);
        end
      end
    end

    // rounding and clamping edges
    for (int n = 0; n < RANDOM_VECTORS / 4; n++) begin
      int e;
      e = $urandom_range(12);
      drive(edge_acc(e), ($urandom_range(1)) ? INT32_MAX : INT32_MIN, e);
    end

    // uniform operands, with small shifts and multipliers weighted up
    for (int n = 0; n < RANDOM_VECTORS; n++) begin
      int a;
      int m;
      int e;
      a = $urandom();
      m = $urandom();
      e = $urandom_range(31);
      case ($urandom_range(
          3
      ))
        0: a = a >>> $urandom_range(31);
        1: m = m >>> $urandom_range(31);
        2: e = $urandom_range(4);
        default: ;
      endcase
      drive(a, m, e);
    end

    // flush the last vectors out with zeros
    repeat (`VD_RQL_LAT + 1) drive(0, 0, 0);
    @(negedge clk);

    $display("vectors %0d, checks %0d, saturated %0d", cycle, checks, saturated);
    if (checks < RANDOM_VECTORS) begin
      $error("only %0d checks ran", checks);
      errors++;
    end
    if (saturated == 0) begin
      $error("no saturated lane seen");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
