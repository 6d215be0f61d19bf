// Unit testbench for the flop FIFO.
module tb_vd_fifo #(
    parameter DEPTH = 4
);

  localparam WIDTH = 16;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam CYCLES = 20000;
  localparam RESET_CYCLE = CYCLES / 2;
  localparam WATCHDOG_CYCLES = CYCLES + 200;

  reg                clk;
  reg                rst_n;
  reg                clear;
  reg                in_valid;
  wire               in_ready;
  reg  [  WIDTH-1:0] in_data;
  wire               out_valid;
  reg                out_ready;
  wire [  WIDTH-1:0] out_data;
  wire [COUNT_W-1:0] count;

  vd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // REFERENCE MODEL
  class fifo_model;
    bit [WIDTH-1:0] entries[$];

    function void flush();
      entries.delete();
    endfunction

    // Clear wins over a push in the same cycle, as the flush drops everything.
    function void step(bit push, bit pop, bit flush_now, bit [WIDTH-1:0] data);
      if (flush_now) begin
        entries.delete();
        return;
      end
      if (pop) void'(entries.pop_front());
      if (push) entries.push_back(data);
    endfunction
  endclass

  // STIMULUS
  class fifo_stimulus;
    int push_percent;
    int pop_percent;
    int phase_left;

    function void next_phase();
      int choice = $urandom_range(3);
      case (choice)
        0: begin
          push_percent = 90;
          pop_percent  = 20;
        end
        1: begin
          push_percent = 20;
          pop_percent  = 90;
        end
        2: begin
          push_percent = 50;
          pop_percent  = 50;
        end
        default: begin
          push_percent = 100;
          pop_percent  = 100;
        end
      endcase
      phase_left = $urandom_range(200, 10);
    endfunction

    function void draw(output bit valid, output bit ready, output bit flush_now);
      if (phase_left == 0) next_phase();
      phase_left--;
      valid = ($urandom_range(99) < push_percent);
      ready = ($urandom_range(99) < pop_percent);
      flush_now = ($urandom_range(299) == 0);
    endfunction
  endclass

  fifo_model    model;
  fifo_stimulus stimulus;
  int           errors;
  int           checks;
  int           cycles_full;
  int           cycles_empty;
  int           push_and_pop;
  int           clears_with_data;
  int           blocked_pushes;
  int           blocked_pops;

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // ASSERTIONS
  wire stalled = out_valid && !out_ready && !clear;

  head_held :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> out_valid && $stable(out_data));

  flags_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid == (count != '0)) && (in_ready == (count != COUNT_W'(DEPTH))));

  // CHECKS
  task automatic check_outputs();
    int size;
    size = model.entries.size();
    checks++;
    if (out_valid !== (size != 0)) begin
      $error("out_valid %b with %0d entries in the model", out_valid, size);
      errors++;
    end
    if (in_ready !== (size != DEPTH)) begin
      $error("in_ready %b with %0d entries in the model", in_ready, size);
      errors++;
    end
    if (count !== size[COUNT_W-1:0]) begin
      $error("count %0d, model holds %0d", count, size);
      errors++;
    end
    if (size != 0 && out_data !== model.entries[0]) begin
      $error("out_data %h, model head %h", out_data, model.entries[0]);
      errors++;
    end
  endtask

  task automatic apply_reset();
    rst_n     = 1'b0;
    clear     = 1'b0;
    in_valid  = 1'b0;
    out_ready = 1'b0;
    in_data   = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model.flush();
  endtask

  // MAIN
  initial begin
    bit valid;
    bit ready;
    bit flush_now;
    bit push;
    bit pop;

    model    = new();
    stimulus = new();
    apply_reset();

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle == RESET_CYCLE) apply_reset();
      check_outputs();

      // coverage of corner states
      if (model.entries.size() == DEPTH) cycles_full++;
      if (model.entries.size() == 0) cycles_empty++;

      stimulus.draw(valid, ready, flush_now);
      in_valid  = valid;
      out_ready = ready;
      clear     = flush_now;
      in_data   = WIDTH'($urandom);

      push      = valid && in_ready;
      pop       = ready && out_valid;
      if (push && pop && !flush_now) push_and_pop++;
      if (flush_now && model.entries.size() != 0) clears_with_data++;
      if (valid && !in_ready) blocked_pushes++;
      if (ready && !out_valid) blocked_pops++;
      model.step(push, pop, flush_now, in_data);
      @(negedge clk);
    end
    check_outputs();

    $display("checks %0d, full %0d, empty %0d, push and pop %0d, clears %0d, blocked %0d/%0d",
             checks, cycles_full, cycles_empty, push_and_pop, clears_with_data, blocked_pushes,
             blocked_pops);

    if (checks != CYCLES + 1) begin
      $error("ran %0d checks, expected %0d", checks, CYCLES + 1);
      errors++;
    end
    if (cycles_full == 0 || cycles_empty == 0 || clears_with_data == 0) begin
      $error("corner states not reached");
      errors++;
    end
    if (blocked_pushes == 0 || blocked_pops == 0) begin
      $error("no push into a full or pop from an empty FIFO");
      errors++;
    end

    // a one-entry FIFO is never both readable and writable
    if (DEPTH > 1 && push_and_pop == 0) begin
      $error("no cycle with push and pop together");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
