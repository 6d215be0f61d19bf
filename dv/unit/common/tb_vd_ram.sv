// Unit testbench for the single-port and two-port RAM wrappers.
module tb_vd_ram #(
    parameter WIDTH = 8,
    parameter DEPTH = 16
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CYCLES = 20000;
  localparam WATCHDOG_CYCLES = CYCLES + 100;
  localparam HOT_ADDRESSES = 4;

  reg               clk;

  // single-port wrapper
  reg               sp_en;
  reg               sp_we;
  reg  [ADDR_W-1:0] sp_addr;
  reg  [ WIDTH-1:0] sp_wdata;
  wire [ WIDTH-1:0] sp_rdata;

  // two-port wrapper
  reg               tp_wr_en;
  reg  [ADDR_W-1:0] tp_wr_addr;
  reg  [ WIDTH-1:0] tp_wr_data;
  reg               tp_rd_en;
  reg  [ADDR_W-1:0] tp_rd_addr;
  wire [ WIDTH-1:0] tp_rd_data;

  vd_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) ram_sp (
      .clk  (clk),
      .en   (sp_en),
      .we   (sp_we),
      .addr (sp_addr),
      .wdata(sp_wdata),
      .rdata(sp_rdata)
  );

  vd_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) ram_1r1w (
      .clk    (clk),
      .wr_en  (tp_wr_en),
      .wr_addr(tp_wr_addr),
      .wr_data(tp_wr_data),
      .rd_en  (tp_rd_en),
      .rd_addr(tp_rd_addr),
      .rd_data(tp_rd_data)
  );

  // REFERENCE MODEL
  // Words never written read as X, and so does a read that meets a write.
  class ram_model;
    logic [WIDTH-1:0] words[int];

    function logic [WIDTH-1:0] read(int address);
      if (words.exists(address)) return words[address];
      return 'x;
    endfunction

    function void write(int address, logic [WIDTH-1:0] data);
      words[address] = data;
    endfunction
  endclass

  ram_model             sp_model;
  ram_model             tp_model;
  logic     [WIDTH-1:0] sp_expected;
  logic     [WIDTH-1:0] tp_expected;
  int                   errors;
  int                   checks;
  int                   sp_hits;
  int                   sp_holds;
  int                   sp_write_x;
  int                   tp_hits;
  int                   tp_holds;
  int                   tp_collisions;
  int                   tp_bypass_writes;

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // STIMULUS HELPERS
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Most accesses go to a few addresses so that reads find written words.
  function automatic int random_address();
    if (DEPTH > HOT_ADDRESSES && $urandom_range(3) != 0) return $urandom_range(HOT_ADDRESSES - 1);
    return $urandom_range(DEPTH - 1);
  endfunction

  // CHECKS
  task automatic check_reads();
    checks++;
    if (sp_rdata !== sp_expected) begin
      $error("single-port rdata %h, expected %h", sp_rdata, sp_expected);
      errors++;
    end
    if (tp_rd_data !== tp_expected) begin
      $error("two-port rd_data %h, expected %h", tp_rd_data, tp_expected);
      errors++;
    end
  endtask

  // MAIN
  initial begin
    sp_model    = new();
    tp_model    = new();
    sp_expected = 'x;
    tp_expected = 'x;
    sp_en       = 1'b0;
    sp_we       = 1'b0;
    tp_wr_en    = 1'b0;
    tp_rd_en    = 1'b0;
    @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // single-port access
      sp_en    = ($urandom_range(9) < 7);
      sp_we    = ($urandom_range(9) < 4);
      sp_addr  = ADDR_W'(random_address());
      sp_wdata = random_word();
      if (sp_en && sp_we) begin
        sp_expected = 'x;
        sp_write_x++;
        sp_model.write(int'(sp_addr), sp_wdata);
      end else if (sp_en) begin
        sp_expected = sp_model.read(int'(sp_addr));
        if (!$isunknown(sp_expected)) sp_hits++;
      end else begin
        sp_holds++;
      end

      // two-port access, read before write
      tp_wr_en   = ($urandom_range(9) < 5);
      tp_rd_en   = ($urandom_range(9) < 7);
      tp_wr_addr = ADDR_W'(random_address());
      tp_rd_addr = ADDR_W'(random_address());
      tp_wr_data = random_word();
      if (tp_rd_en && tp_wr_en && tp_rd_addr == tp_wr_addr) begin
        tp_expected = 'x;
        tp_collisions++;
      end else if (tp_rd_en) begin
        tp_expected = tp_model.read(int'(tp_rd_addr));
        if (!$isunknown(tp_expected)) tp_hits++;
        if (tp_wr_en) tp_bypass_writes++;
      end else begin
        tp_holds++;
      end
      if (tp_wr_en) tp_model.write(int'(tp_wr_addr), tp_wr_data);

      @(negedge clk);
      check_reads();
    end

    $display("checks %0d, single-port hits %0d holds %0d writes %0d", checks, sp_hits, sp_holds,
             sp_write_x);
    $display("two-port hits %0d holds %0d collisions %0d reads beside a write %0d", tp_hits,
             tp_holds, tp_collisions, tp_bypass_writes);

    if (checks != CYCLES) begin
      $error("ran %0d checks, expected %0d", checks, CYCLES);
      errors++;
    end
    if (sp_hits == 0 || sp_holds == 0 || sp_write_x == 0) begin
      $error("single-port cases not reached");
      errors++;
    end
    if (tp_hits == 0 || tp_holds == 0 || tp_collisions == 0 || (DEPTH > 1 && tp_bypass_writes == 0))
    begin
      $error("two-port cases not reached");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
