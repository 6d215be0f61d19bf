// Reciprocal ROM against the Q31 reciprocals computed here.
module tb_vd_rom_recip;

  localparam ENTRIES = 1024;
  localparam ADDR_W = $clog2(ENTRIES);
  localparam RANDOM_READS = 4000;
  localparam WATCHDOG_CYCLES = ENTRIES + RANDOM_READS + 100;
  localparam longint Q31_ONE = 64'd1 << 31;
  localparam longint Q31_MAX = Q31_ONE - 1;

  reg               clk;
  reg               en;
  reg  [ADDR_W-1:0] addr;
  wire [      31:0] data;

  vd_rom_recip dut (
      .clk (clk),
      .en  (en),
      .addr(addr),
      .data(data)
  );

  int          errors;
  int          checks;
  int          holds;
  logic [31:0] expected;

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // REFERENCE
  function automatic longint reciprocal(longint n);
    longint value;
    value = (Q31_ONE + n / 2) / n;
    return (value > Q31_MAX) ? Q31_MAX : value;
  endfunction

  // A rounded reciprocal r of n satisfies r * n <= 2^31 + n / 2 < (r + 1) * n.
  function automatic bit is_rounded_reciprocal(longint n, longint r);
    longint target;
    if (n == 1) return r == Q31_MAX;
    target = Q31_ONE + n / 2;
    return (r * n <= target) && (target < (r + 1) * n);
  endfunction

  task automatic check(longint n);
    checks++;
    if (data !== expected) begin
      $error("entry for n = %0d reads %h, expected %h", n, data, expected);
      errors++;
    end
    if (!is_rounded_reciprocal(n, longint'(data))) begin
      $error("entry for n = %0d reads %h, which is not its rounded reciprocal", n, data);
      errors++;
    end
  endtask

  // MAIN
  initial begin
    longint n;
    en   = 1'b0;
    addr = '0;
    @(negedge clk);

    // every entry in order
    for (int address = 0; address < ENTRIES; address++) begin
      en   = 1'b1;
      addr = ADDR_W'(address);
      @(negedge clk);
      n = longint'(address) + 1;
      expected = 32'(reciprocal(n));
      check(n);
    end

    // random order, data held while en is low
    n = ENTRIES;
    for (int read = 0; read < RANDOM_READS; read++) begin
      en   = ($urandom_range(3) != 0);
      addr = ADDR_W'($urandom);
      if (en) n = longint'(addr) + 1;
      else holds++;
      @(negedge clk);
      expected = 32'(reciprocal(n));
      check(n);
    end

    $display("checks %0d, holds %0d", checks, holds);
    if (checks != ENTRIES + RANDOM_READS) begin
      $error("ran %0d checks, expected %0d", checks, ENTRIES + RANDOM_READS);
      errors++;
    end
    if (holds == 0) begin
      $error("en never low");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
