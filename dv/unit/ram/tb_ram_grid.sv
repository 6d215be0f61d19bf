// SRAM macro grids against the behavioural RAM wrappers.
module tb_ram_grid #(
    parameter WIDTH  = 256,
    parameter DEPTH  = 512,
    parameter COPIES = 1
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam RANDOM_CYCLES = 6000;
  localparam WATCHDOG_CYCLES = 12 * DEPTH + 4 * RANDOM_CYCLES + 1000;

  reg               clk;

  // PORTS
  // Each grid and its behavioural wrapper take the same stimulus, every copy of the request equal.
  reg               sp_en;
  reg               sp_we;
  reg  [ADDR_W-1:0] sp_addr;
  reg  [ WIDTH-1:0] sp_wdata;
  wire [ WIDTH-1:0] sp_rdata_grid;
  wire [ WIDTH-1:0] sp_rdata_ref;

  reg               tp_wr_en;
  reg  [ADDR_W-1:0] tp_wr_addr;
  reg  [ WIDTH-1:0] tp_wr_data;
  reg               tp_rd_en;
  reg  [ADDR_W-1:0] tp_rd_addr;
  wire [ WIDTH-1:0] tp_rd_data_grid;
  wire [ WIDTH-1:0] tp_rd_data_ref;

  vd_ram_grid_sp #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .COPIES(COPIES)
  ) u_grid_sp (
      .clk  (clk),
      .en   ({COPIES{sp_en}}),
      .we   ({COPIES{sp_we}}),
      .addr ({COPIES{sp_addr}}),
      .wdata(sp_wdata),
      .rdata(sp_rdata_grid)
  );

  vd_ram_sp #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .COPIES(COPIES)
  ) u_ref_sp (
      .clk  (clk),
      .en   ({COPIES{sp_en}}),
      .we   ({COPIES{sp_we}}),
      .addr ({COPIES{sp_addr}}),
      .wdata(sp_wdata),
      .rdata(sp_rdata_ref)
  );

  vd_ram_grid_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .COPIES(COPIES)
  ) u_grid_1r1w (
      .clk    (clk),
      .wr_en  ({COPIES{tp_wr_en}}),
      .wr_addr({COPIES{tp_wr_addr}}),
      .wr_data(tp_wr_data),
      .wr_bits({(COPIES * WIDTH) {1'b1}}),
      .rd_en  ({COPIES{tp_rd_en}}),
      .rd_addr({COPIES{tp_rd_addr}}),
      .rd_data(tp_rd_data_grid)
  );

  vd_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .COPIES(COPIES)
  ) u_ref_1r1w (
      .clk    (clk),
      .wr_en  ({COPIES{tp_wr_en}}),
      .wr_addr({COPIES{tp_wr_addr}}),
      .wr_data(tp_wr_data),
      .rd_en  ({COPIES{tp_rd_en}}),
      .rd_addr({COPIES{tp_rd_addr}}),
      .rd_data(tp_rd_data_ref)
  );

  // Lane writes, where the word splits into 8 lanes
  localparam LANES = (WIDTH % 8 == 0) ? 8 : 1;
  reg  [LANES-1:0] mk_wr_lanes;
  wire [WIDTH-1:0] mk_wr_bits;
  wire [WIDTH-1:0] mk_rd_data_grid;
  wire [WIDTH-1:0] mk_rd_data_ref;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_bits
    assign mk_wr_bits[lane*(WIDTH/LANES)+:WIDTH/LANES] = {(WIDTH / LANES) {mk_wr_lanes[lane]}};
  end

  vd_ram_grid_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .COPIES(COPIES)
  ) u_grid_mask (
      .clk    (clk),
      .wr_en  ({COPIES{|mk_wr_lanes}}),
      .wr_addr({COPIES{tp_wr_addr}}),
      .wr_data(tp_wr_data),
      .wr_bits({COPIES{mk_wr_bits}}),
      .rd_en  ({COPIES{tp_rd_en}}),
      .rd_addr({COPIES{tp_rd_addr}}),
      .rd_data(mk_rd_data_grid)
  );

  vd_ram_1r1w_mask #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .LANES (LANES),
      .COPIES(COPIES)
  ) u_ref_mask (
      .clk     (clk),
      .wr_lanes({COPIES{mk_wr_lanes}}),
      .wr_addr ({COPIES{tp_wr_addr}}),
      .wr_data (tp_wr_data),
      .rd_en   ({COPIES{tp_rd_en}}),
      .rd_addr ({COPIES{tp_rd_addr}}),
      .rd_data (mk_rd_data_ref)
  );

  // GRID SHAPES
  int sp_words;
  int sp_bits;
  int sp_rows;
  int sp_cols;
  int tp_words;
  int tp_bits;
  int tp_rows;
  int tp_cols;

  int errors;
  int sp_checks;
  int sp_known;
  int sp_holds;
  int tp_checks;
  int tp_known;
  int tp_holds;
  int tp_side_writes;
  int tp_row_changes;
  int mk_checks;
  int mk_known;
  int mk_partial_writes;
  logic [WIDTH-1:0] tp_last_read;
  logic [ADDR_W-1:0] tp_last_row_addr;

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // CHECKS
  // Read data must match the wrapper in all four states, so an undefined word stays undefined.
  always @(negedge clk) begin
    sp_checks++;
    if (sp_rdata_grid !== sp_rdata_ref) begin
      errors++;
      if (errors < 10) $error("single-port grid %h, wrapper %h", sp_rdata_grid, sp_rdata_ref);
    end else if (!$isunknown(sp_rdata_ref)) begin
      sp_known++;
    end
    tp_checks++;
    if (tp_rd_data_grid !== tp_rd_data_ref) begin
      errors++;
      if (errors < 10) $error("two-port grid %h, wrapper %h", tp_rd_data_grid, tp_rd_data_ref);
    end else if (!$isunknown(tp_rd_data_ref)) begin
      tp_known++;
    end
    mk_checks++;
    if (mk_rd_data_grid !== mk_rd_data_ref) begin
      errors++;
      if (errors < 10) $error("lane grid %h, wrapper %h", mk_rd_data_grid, mk_rd_data_ref);
    end else if (!$isunknown(mk_rd_data_ref)) begin
      mk_known++;
    end
  end

  // STIMULUS HELPERS
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  task automatic idle();
    sp_en    = 1'b0;
    sp_we    = 1'b0;
    tp_wr_en = 1'b0;
    tp_rd_en = 1'b0;
    mk_wr_lanes = '0;
  endtask

  task automatic sp_access(input bit write, input int address, input logic [WIDTH-1:0] data);
    sp_en    = 1'b1;
    sp_we    = write;
    sp_addr  = ADDR_W'(address);
    sp_wdata = data;
  endtask

  task automatic tp_write(input int address, input logic [WIDTH-1:0] data);
    tp_wr_en    = 1'b1;
    tp_wr_addr  = ADDR_W'(address);
    tp_wr_data  = data;
    mk_wr_lanes = '1;
  endtask

  task automatic tp_read(input int address);
    tp_rd_en   = 1'b1;
    tp_rd_addr = ADDR_W'(address);
  endtask

  // Fill every word, the two-port RAM reading the word half the array away in the same cycle.
  task automatic fill(input bit invert, ref logic [WIDTH-1:0] image[DEPTH]);
    for (int address = 0; address < DEPTH; address++) begin
      idle();
      image[address] = invert ? ~image[address] : random_word();
      sp_access(1'b1, address, image[address]);
      tp_write(address, image[address]);
      if (DEPTH > 1) begin
        tp_read((address + DEPTH / 2) % DEPTH);
        tp_side_writes++;
      end
      @(posedge clk);
      #1;
    end
    idle();
  endtask

  task automatic read_all();
    for (int address = 0; address < DEPTH; address++) begin
      idle();
      sp_access(1'b0, address, random_word());
      tp_read(address);
      @(posedge clk);
      #1;
    end
    idle();
  endtask

  // Back-to-back reads on both sides of every grid row boundary.
  task automatic boundaries(input int words);
    int order[4];
    for (int boundary = words; boundary < DEPTH; boundary += words) begin
      order = '{boundary - 1, boundary, boundary - 1, (boundary + 1) % DEPTH};
      foreach (order[step]) begin
        idle();
        sp_access(1'b0, order[step], random_word());
        tp_read(order[step]);
        @(posedge clk);
        #1;
      end
    end
    idle();
  endtask

  // Random traffic, with writes beside reads and idle cycles that hold the read data.
  task automatic random_traffic();
    int rd_address;
    int wr_address;
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      idle();
      if ($urandom_range(9) < 7) begin
        sp_access($urandom_range(9) < 3, $urandom_range(DEPTH - 1), random_word());
      end
      rd_address = $urandom_range(DEPTH - 1);
      wr_address = ($urandom_range(3) == 0) ? rd_address : $urandom_range(DEPTH - 1);
      if ($urandom_range(9) < 6) tp_read(rd_address);
      if ($urandom_range(9) < 5) begin
        tp_write(wr_address, random_word());
        mk_wr_lanes = LANES'($urandom);
        if (mk_wr_lanes != '1 && mk_wr_lanes != '0) mk_partial_writes++;
      end
      if (tp_rd_en && tp_wr_en && tp_rd_addr != tp_wr_addr) tp_side_writes++;
      if (!tp_rd_en) tp_holds++;
      if (!sp_en) sp_holds++;
      if (tp_rd_en && (tp_rd_addr / tp_words) != (tp_last_row_addr / tp_words)) tp_row_changes++;
      if (tp_rd_en) tp_last_row_addr = tp_rd_addr;
      @(posedge clk);
      #1;
    end
    idle();
  endtask

  // Read one word, then write it with the read port idle: the read data must not move.
  task automatic hold_over_write();
    for (int trial = 0; trial < 8; trial++) begin
      int address = $urandom_range(DEPTH - 1);
      idle();
      tp_read(address);
      sp_access(1'b0, address, random_word());
      @(posedge clk);
      #1;
      idle();
      tp_last_read = tp_rd_data_grid;
      tp_write(address, random_word());
      @(posedge clk);
      #1;
      idle();
      repeat (2) @(posedge clk);
      #1;
      if (tp_rd_data_grid !== tp_last_read) begin
        errors++;
        $error("two-port read data moved from %h to %h with the read port idle", tp_last_read,
               tp_rd_data_grid);
      end
      tp_holds += 3;
      sp_holds += 3;
    end
  endtask

  // EXPECTED SHAPE
  // The test list gives the grid that the macro plan expects, worked out apart from the RTL.
  task automatic check_shape(input string side, input int words, input int bits, input int rows,
                             input int cols);
    int expected[4];
    string names[4] = '{"WORDS", "BITS", "ROWS", "COLS"};
    int seen[4];
    seen = '{words, bits, rows, cols};
    foreach (names[index]) begin
      if (!$value$plusargs({side, "_", names[index], "=%d"}, expected[index])) begin
        errors++;
        $error("plusarg +%s_%s is missing", side, names[index]);
      end else if (expected[index] != seen[index]) begin
        errors++;
        $error("%s grid %s is %0d, the plan expects %0d", side, names[index], seen[index],
               expected[index]);
      end
    end
  endtask

  // MAIN
  logic [WIDTH-1:0] image[DEPTH];

  initial begin
    idle();
    tp_last_row_addr = '0;
    sp_words = u_grid_sp.WORDS;
    sp_bits = u_grid_sp.BITS;
    sp_rows = u_grid_sp.ROWS;
    sp_cols = u_grid_sp.COLS;
    tp_words = u_grid_1r1w.WORDS;
    tp_bits = u_grid_1r1w.BITS;
    tp_rows = u_grid_1r1w.ROWS;
    tp_cols = u_grid_1r1w.COLS;
    $display("single-port %0d x %0d: %0d x %0d grid of %0d x %0d macros", DEPTH, WIDTH, sp_rows,
             sp_cols, sp_words, sp_bits);
    $display("two-port %0d x %0d: %0d x %0d grid of %0d x %0d macros", DEPTH, WIDTH, tp_rows,
             tp_cols, tp_words, tp_bits);
    $display("%0d request copies: single-port groups of %0d macros, two-port groups of %0d",
             COPIES, u_grid_sp.GROUP_MACROS, u_grid_1r1w.GROUP_MACROS);
    check_shape("SP", sp_words, sp_bits, sp_rows, sp_cols);
    check_shape("TP", tp_words, tp_bits, tp_rows, tp_cols);
    repeat (2) @(posedge clk);
    #1;

    // every word and every bit at both values
    fill(1'b0, image);
    read_all();
    fill(1'b1, image);
    read_all();
    boundaries(tp_words);
    boundaries(sp_words);
    hold_over_write();
    random_traffic();
    read_all();
    repeat (2) @(posedge clk);
    #1;

    $display("single-port checks %0d, known %0d, holds %0d", sp_checks, sp_known, sp_holds);
    $display("two-port checks %0d, known %0d, holds %0d, reads beside a write %0d, row changes %0d",
             tp_checks, tp_known, tp_holds, tp_side_writes, tp_row_changes);
    $display("lane writes: checks %0d, known %0d, partial writes %0d", mk_checks, mk_known,
             mk_partial_writes);
    if (sp_known < 2 * DEPTH || tp_known < 2 * DEPTH || sp_holds == 0 || tp_holds == 0 ||
        tp_side_writes == 0 || (tp_rows > 1 && tp_row_changes == 0) || mk_known < 2 * DEPTH ||
        (LANES > 1 && mk_partial_writes == 0)) begin
      errors++;
      $error("cases not reached");
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
