// RAM wrapper checkers against copies that disagree for one cycle.
module tb_ram_copies #(
    parameter COPIES = 3
);

  localparam DEPTH = 512;
  localparam ADDR_W = 9;
  localparam LANES = 8;
  localparam TRAFFIC_CYCLES = 400;
  localparam WATCHDOG_CYCLES = 2 * TRAFFIC_CYCLES + 200;

  reg                     clk;

  // CHECKERS
  // Each checker only counts its failures here, so that the test can expect them.
  reg [       COPIES-1:0] tp_wr_en;
  reg [COPIES*ADDR_W-1:0] tp_wr_addr;
  reg [       COPIES-1:0] tp_rd_en;
  reg [COPIES*ADDR_W-1:0] tp_rd_addr;
  reg [       COPIES-1:0] sp_en;
  reg [       COPIES-1:0] sp_we;
  reg [COPIES*ADDR_W-1:0] sp_addr;
  reg [ COPIES*LANES-1:0] mk_wr_lanes;

  vd_ram_1r1w_sva #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .COPIES(COPIES),
      .REPORT(1'b0)
  ) u_tp_sva (
      .clk    (clk),
      .wr_en  (tp_wr_en),
      .wr_addr(tp_wr_addr),
      .rd_en  (tp_rd_en),
      .rd_addr(tp_rd_addr)
  );

  vd_ram_sp_sva #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .COPIES(COPIES),
      .REPORT(1'b0)
  ) u_sp_sva (
      .clk (clk),
      .en  (sp_en),
      .we  (sp_we),
      .addr(sp_addr)
  );

  vd_ram_1r1w_mask_sva #(
      .LANES (LANES),
      .COPIES(COPIES),
      .REPORT(1'b0)
  ) u_mk_sva (
      .clk     (clk),
      .wr_lanes(mk_wr_lanes)
  );

  int errors;
  int faults;

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // STIMULUS
  task automatic drive_equal();
    logic [ADDR_W-1:0] address;
    tp_wr_en = {COPIES{1'($urandom)}};
    address = ADDR_W'($urandom_range(DEPTH - 1));
    tp_wr_addr = {COPIES{address}};
    tp_rd_en = {COPIES{1'($urandom)}};
    address = ADDR_W'($urandom_range(DEPTH - 1));
    tp_rd_addr = {COPIES{address}};
    sp_en = {COPIES{1'($urandom)}};
    sp_we = {COPIES{1'($urandom)}};
    address = ADDR_W'($urandom_range(DEPTH - 1));
    sp_addr = {COPIES{address}};
    mk_wr_lanes = {COPIES{LANES'($urandom)}};
  endtask

  function automatic int failures();
    return u_tp_sva.failures + u_sp_sva.failures + u_mk_sva.failures;
  endfunction

  task automatic expect_failures(input string what, input int expected);
    @(negedge clk);
    if (failures() != expected) begin
      errors++;
      $error("%s: %0d checker failures, expected %0d", what, failures(), expected);
    end
  endtask

  // One bit of one copy of one field differs for a cycle, which must fail exactly one assertion.
  task automatic one_fault(input int field);
    int copy = $urandom_range(COPIES - 1, 1);
    int failures_before = failures();
    int bit_index = $urandom_range(ADDR_W - 1);
    string name;
    drive_equal();
    tp_wr_en = '1;
    tp_rd_en = '1;
    sp_en = '1;
    case (field)
      0: begin
        name = "two-port write enable";
        tp_wr_en[copy] = 1'b0;
      end
      1: begin
        name = "two-port write address";
        tp_wr_addr[copy*ADDR_W+bit_index] = !tp_wr_addr[copy*ADDR_W+bit_index];
      end
      2: begin
        name = "two-port read enable";
        tp_rd_en[copy] = 1'b0;
      end
      3: begin
        name = "two-port read address";
        tp_rd_addr[copy*ADDR_W+bit_index] = !tp_rd_addr[copy*ADDR_W+bit_index];
      end
      4: begin
        name = "single-port enable";
        sp_en[copy] = 1'b0;
      end
      5: begin
        name = "single-port write enable";
        sp_we[copy] = !sp_we[copy];
      end
      6: begin
        name = "single-port address";
        sp_addr[copy*ADDR_W+bit_index] = !sp_addr[copy*ADDR_W+bit_index];
      end
      default: begin
        name = "lanes";
        bit_index = $urandom_range(LANES - 1);
        mk_wr_lanes[copy*LANES+bit_index] = !mk_wr_lanes[copy*LANES+bit_index];
      end
    endcase
    expect_failures($sformatf("%s, copy %0d", name, copy), failures_before + 1);
    faults++;
    drive_equal();
    expect_failures("equal copies after a fault", failures_before + 1);
  endtask

  // MAIN
  initial begin
    errors = 0;
    faults = 0;

    // Idle ports after a random start: the address and write enable copies may differ.
    tp_wr_en = '0;
    tp_rd_en = '0;
    sp_en = '0;
    mk_wr_lanes = '0;
    for (int cycle = 0; cycle < 8; cycle++) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        tp_wr_addr[copy*ADDR_W+:ADDR_W] = ADDR_W'($urandom_range(DEPTH - 1));
        tp_rd_addr[copy*ADDR_W+:ADDR_W] = ADDR_W'($urandom_range(DEPTH - 1));
        sp_addr[copy*ADDR_W+:ADDR_W] = ADDR_W'($urandom_range(DEPTH - 1));
        sp_we[copy] = 1'($urandom);
      end
      @(negedge clk);
    end
    expect_failures("idle start", 0);

    for (int cycle = 0; cycle < TRAFFIC_CYCLES; cycle++) begin
      drive_equal();
      @(negedge clk);
    end
    expect_failures("equal copies", 0);

    for (int trial = 0; trial < 4; trial++) begin
      for (int field = 0; field < 8; field++) one_fault(field);
    end

    $display("%0d faults, %0d checker failures", faults, failures());
    if (faults != 32 || failures() != faults) errors++;
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
