// Unit testbench for the 64 x 64 multiplier.
module tb_mul64;

  localparam LATENCY = 4;
  localparam CYCLES = 40000;
  localparam WATCHDOG_CYCLES = CYCLES + 500;

  reg          clk;
  reg          rst_n;
  reg          flush;
  reg          in_valid;
  reg  [ 63:0] in_a;
  reg  [ 63:0] in_b;
  wire         out_valid;
  wire [127:0] out_product;

  vd_mul64 dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .in_valid   (in_valid),
      .in_a       (in_a),
      .in_b       (in_b),
      .out_valid  (out_valid),
      .out_product(out_product)
  );

  // OPERANDS
  // Corner values mixed with random ones, so carries ripple across every section.
  function automatic bit [63:0] draw_operand();
    int choice;
    bit [63:0] value;
    choice = $urandom_range(11);
    case (choice)
      0: value = 64'd0;
      1: value = 64'd1;
      2: value = '1;
      3: value = 64'h8000_0000_0000_0000;
      4: value = 64'h0000_0000_FFFF_FFFF;
      5: value = 64'hFFFF_FFFF_0000_0000;
      6: value = 64'h0000_FFFF_0000_FFFF;
      7: value = 64'hFFFF_0000_FFFF_0000;
      8: value = 64'h1 << $urandom_range(63);
      9: value = '1 >> $urandom_range(63);
      default: value = {$urandom, $urandom};
    endcase
    return value;
  endfunction

  // EXPECTED RESULTS
  // Slot c of the queue holds the product launched c cycles ago, so flushes can drop them all.
  typedef struct {
    bit         valid;
    bit [127:0] product;
  } launch_t;

  launch_t in_flight         [$];
  int      errors;
  int      checks;
  int      flushes_with_work;
  int      corner_hits;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // CHECK ONE CYCLE
  task automatic check_outputs();
    launch_t oldest;
    oldest = in_flight[LATENCY-1];
    if (out_valid !== oldest.valid) begin
      $error("out_valid %b, expected %b", out_valid, oldest.valid);
      errors++;
    end else if (oldest.valid) begin
      checks++;
      if (out_product !== oldest.product) begin
        $error("product %h, expected %h", out_product, oldest.product);
        errors++;
      end
    end
  endtask

  // MAIN
  initial begin
    launch_t next;
    bit      valid_now;
    bit      flush_now;

    rst_n    = 1'b0;
    flush    = 1'b0;
    in_valid = 1'b0;
    in_a     = '0;
    in_b     = '0;
    for (int stage = 0; stage < LATENCY; stage++) in_flight.push_back('{1'b0, '0});
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      check_outputs();

      valid_now = ($urandom_range(99) < 80);
      flush_now = ($urandom_range(499) == 0);
      in_valid  = valid_now;
      flush     = flush_now;
      in_a      = draw_operand();
      in_b      = draw_operand();
      if (in_a == '1 && in_b == '1) corner_hits++;

      next.valid   = valid_now;
      next.product = {64'd0, in_a} * {64'd0, in_b};
      void'(in_flight.pop_back());
      in_flight.push_front(next);
      if (flush_now) begin
        foreach (in_flight[stage]) begin
          if (in_flight[stage].valid && stage > 0) flushes_with_work++;
          in_flight[stage].valid = 1'b0;
        end
      end
      @(negedge clk);
    end
    check_outputs();

    $display("checks %0d, flushes with work %0d, all-ones pairs %0d", checks, flushes_with_work,
             corner_hits);
    if (checks < CYCLES / 2) begin
      $error("only %0d products checked", checks);
      errors++;
    end
    if (flushes_with_work == 0 || corner_hits == 0) begin
      $error("flush with work in flight or all-ones operands not reached");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
