// Unit testbench for the requantizer.
`include "vd_defines.vh"

module tb_requant;

  localparam int LANES = 64;
  localparam int OUT_LANES = 32;
  localparam int TABLES = 64;
  localparam int RANDOM_PHASES = 12;
  localparam int BAGS_PER_PHASE = 150;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam longint Q31_ONE = 64'sd1 <<< 31;
  localparam int INT32_MIN = 32'h8000_0000;
  localparam int INT32_MAX = 32'h7fff_ffff;

  // DUT SIGNALS
  logic                     clk;
  logic                     rst_n;
  logic                     abort;
  wire                      idle;
  logic                     tbl_wr_valid;
  logic                     tbl_wr_bank;
  logic [    `VD_TBL_W-1:0] tbl_wr_index;
  logic [     `VD_TD_W-1:0] tbl_wr_data;
  logic                     ro_valid;
  wire                      ro_ready;
  logic [    `VD_ACC_W-1:0] ro_data;
  logic [   `VD_BEAT_W-1:0] ro_beat;
  logic                     ro_last;
  logic                     ro_bank;
  logic [    `VD_TBL_W-1:0] ro_table;
  logic [   `VD_MODE_W-1:0] ro_mode;
  logic [  `VD_BEATS_W-1:0] ro_beats;
  logic [  `VD_CAUSE_W-1:0] ro_cause;
  logic [    `VD_LEN_W-1:0] ro_count;
  logic [              9:0] ro_recip_addr;
  logic [   `VD_ADDR_W-1:0] ro_emb_addr;
  logic [   `VD_ADDR_W-1:0] ro_stat_addr;
  logic                     ro_job_last;
  wire                      wq_valid;
  logic                     wq_ready;
  wire  [`VD_BUSDATA_W-1:0] wq_data;
  wire                      wq_first;
  wire                      wq_last;
  wire                      wq_bank;
  wire  [  `VD_BEATS_W-1:0] wq_beats;
  wire  [   `VD_ADDR_W-1:0] wq_emb_addr;
  wire  [   `VD_ADDR_W-1:0] wq_stat_addr;
  wire  [             31:0] wq_status;
  wire                      wq_job_last;

  vd_requant dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .idle         (idle),
      .tbl_wr_valid (tbl_wr_valid),
      .tbl_wr_bank  (tbl_wr_bank),
      .tbl_wr_index (tbl_wr_index),
      .tbl_wr_data  (tbl_wr_data),
      .ro_valid     (ro_valid),
      .ro_ready     (ro_ready),
      .ro_data      (ro_data),
      .ro_beat      (ro_beat),
      .ro_last      (ro_last),
      .ro_bank      (ro_bank),
      .ro_table     (ro_table),
      .ro_mode      (ro_mode),
      .ro_beats     (ro_beats),
      .ro_cause     (ro_cause),
      .ro_count     (ro_count),
      .ro_recip_addr(ro_recip_addr),
      .ro_emb_addr  (ro_emb_addr),
      .ro_stat_addr (ro_stat_addr),
      .ro_job_last  (ro_job_last),
      .wq_valid     (wq_valid),
      .wq_ready     (wq_ready),
      .wq_data      (wq_data),
      .wq_first     (wq_first),
      .wq_last      (wq_last),
      .wq_bank      (wq_bank),
      .wq_beats     (wq_beats),
      .wq_emb_addr  (wq_emb_addr),
      .wq_stat_addr (wq_stat_addr),
      .wq_status    (wq_status),
      .wq_job_last  (wq_job_last)
  );

  // REFERENCE ARITHMETIC
  function automatic int srdhm(int a, int b);
    longint product;
    longint nudge;
    if (a == INT32_MIN && b == INT32_MIN) return INT32_MAX;
    product = longint'(a) * longint'(b);
    nudge   = (product >= 0) ? (64'sd1 <<< 30) : (64'sd1 - (64'sd1 <<< 30));
    // SystemVerilog division truncates toward zero, which is the rounding required here
    return int'((product + nudge) / Q31_ONE);
  endfunction

  function automatic int rdiv(int x, int e);
    longint mask;
    longint rem;
    longint threshold;
    mask = (64'sd1 <<< e) - 1;
    rem = longint'(x) & mask;
    threshold = (mask >>> 1) + ((x < 0) ? 1 : 0);
    return (x >>> e) + ((rem > threshold) ? 1 : 0);
  endfunction

  function automatic int recip(int n);
    longint value;
    value = (Q31_ONE + longint'(n / 2)) / longint'(n);
    return (value > longint'(INT32_MAX)) ? INT32_MAX : int'(value);
  endfunction

  // TABLES
  int table_mult [2][TABLES];
  int table_shift[2][TABLES];

  // EXPECTED BEATS
  typedef struct {
    logic [`VD_BUSDATA_W-1:0] data;
    bit first;
    bit last;
    bit bank;
    logic [`VD_BEATS_W-1:0] beats;
    logic [`VD_ADDR_W-1:0] emb_addr;
    logic [`VD_ADDR_W-1:0] stat_addr;
    logic [31:0] status;
    bit job_last;
  } beat_t;

  // BAG TRANSACTION
  class bag_item;
    rand bit bank;
    rand bit [5:0] table_index;
    rand bit [1:0] mode;
    rand bit [3:0] beats;
    rand bit [7:0] cause;
    rand bit [10:0] count;
    rand bit [57:0] emb_line;
    rand bit [61:0] stat_word;
    rand bit job_last;
    rand int lane_style;
    logic [`VD_ACC_W-1:0] words[];

    constraint c_beats {beats inside {[1 : 8]};}
    constraint c_cause {
      cause dist {
        8'h00 := 85,
        [8'h01 : 8'h7f] :/ 15
      };
    }
    constraint c_count {
      count dist {
        11'd0 := 3,
        [11'd1 : 11'd40] :/ 60,
        [11'd41 : 11'd1024] :/ 37
      };
    }
    constraint c_style {lane_style inside {[0 : 3]};}

    // corner values mixed with small and random ones
    function automatic int lane_value();
      case (lane_style)
        0: return $urandom();
        1: begin
          case ($urandom_range(
              9
          ))
            0: return INT32_MIN;
            1: return INT32_MAX;
            2: return 0;
            3: return 1;
            4: return -1;
            5: return INT32_MIN + 1;
            default: return $urandom();
          endcase
        end
        2: return $signed($urandom_range(32767)) - 16384;
        default: return ($signed($urandom_range(255)) - 128) * int'(count);
      endcase
    endfunction

    function void post_randomize();
      words = new[beats];
      foreach (words[w]) begin
        for (int lane = 0; lane < LANES; lane++) words[w][lane*32+:32] = lane_value();
      end
    endfunction
  endclass

  // STATE
  beat_t expected[$];
  bag_item pending[$];
  int errors;
  int checks;
  int bags_sent;
  int beats_seen;
  int saturated_lanes;
  int bags_with_sat;
  int backpressure_cycles;
  int stall_cycles;
  int aborts;
  bit mean_seen[1025];
  bit shift_seen[32];
  bit corner_mult_seen[2];
  bit allow_table_bank[2];
  bit table_writer_on;
  bit drop_input;
  bit stop_traffic;
  bit ro_fired;
  int ro_percent;
  int wq_percent;
  int cycle_count;

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // MODEL
  task automatic expect_bag(bag_item bag);
    int meff;
    int mult;
    int shift;
    int sat;
    bit zero;
    beat_t beat;
    mult  = table_mult[bag.bank][bag.table_index];
    shift = table_shift[bag.bank][bag.table_index];
    zero  = (bag.cause != 0) || (bag.count == 0);
    meff  = mult;
    if (bag.mode == `VD_MODE_MEAN && !zero) begin
      meff = srdhm(mult, recip(bag.count));
      mean_seen[bag.count] = 1'b1;
    end
    if (!zero) shift_seen[shift] = 1'b1;
    if (!zero && mult == INT32_MIN) corner_mult_seen[0] = 1'b1;
    if (!zero && mult == INT32_MAX) corner_mult_seen[1] = 1'b1;
    sat = 0;
    for (int w = 0; w < bag.beats; w++) begin
      for (int half = 0; half < 2; half++) begin
        beat.data = '0;
        for (int lane = 0; lane < OUT_LANES; lane++) begin
          int acc;
          int value;
          acc   = bag.words[w][(half*OUT_LANES+lane)*32+:32];
          value = rdiv(srdhm(acc, meff), shift);
          if (zero) begin
            beat.data[lane*8+:8] = 8'h00;
          end else if (value > 127) begin
            beat.data[lane*8+:8] = 8'h7f;
            sat++;
          end else if (value < -128) begin
            beat.data[lane*8+:8] = 8'h80;
            sat++;
          end else begin
            beat.data[lane*8+:8] = value[7:0];
          end
        end
        beat.first     = (w == 0 && half == 0);
        beat.last      = (w == bag.beats - 1 && half == 1);
        beat.bank      = bag.bank;
        beat.beats     = bag.beats;
        beat.emb_addr  = {bag.emb_line, 6'd0};
        beat.stat_addr = {bag.stat_word, 2'd0};
        beat.job_last  = bag.job_last;
        beat.status    = {sat[15:0], 8'h00, bag.cause};
        expected.push_back(beat);
      end
    end
    saturated_lanes += sat;
    if (sat != 0) bags_with_sat++;
  endtask

  // TABLE WRITES
  function automatic int pick_mult();
    case ($urandom_range(
        7
    ))
      0: return INT32_MIN;
      1: return INT32_MAX;
      2: return $urandom();
      3: return -$signed($urandom_range(32'h7fff_ffff, 32'h2000_0000));
      default: return $urandom_range(32'h7fff_ffff, 32'h2000_0000);
    endcase
  endfunction

  function automatic int pick_shift();
    case ($urandom_range(
        5
    ))
      0: return 0;
      1: return 31;
      2: return $urandom_range(31);
      default: return $urandom_range(12, 2);
    endcase
  endfunction

  // Called at a falling edge, so the write is taken at the next rising edge.
  task automatic drive_table_write(bit bank, int index);
    int mult;
    int shift;
    mult = pick_mult();
    shift = pick_shift();
    tbl_wr_valid = 1'b1;
    tbl_wr_bank = bank;
    tbl_wr_index = index[5:0];
    tbl_wr_data = {`VD_TD_W{1'b1}};
    tbl_wr_data[`VD_TD_MULT] = mult;
    tbl_wr_data[`VD_TD_SHIFT] = shift[4:0];
    table_mult[bank][index] = mult;
    table_shift[bank][index] = shift;
  endtask

  // RANDOM TABLE WRITER (only into banks that carry no bag)
  initial begin
    tbl_wr_valid = 1'b0;
    tbl_wr_bank  = 1'b0;
    tbl_wr_index = '0;
    tbl_wr_data  = '0;
    forever begin
      @(negedge clk);
      if (table_writer_on) begin
        tbl_wr_valid = 1'b0;
        if ($urandom_range(3) == 0) begin
          for (int bank = 0; bank < 2; bank++) begin
            if (allow_table_bank[bank]) begin
              drive_table_write(bank[0], $urandom_range(TABLES - 1));
              break;
            end
          end
        end
      end
    end
  end

  // READOUT DRIVER

  task automatic drive_bag(bag_item bag);
    expect_bag(bag);
    bags_sent++;
    for (int w = 0; w < bag.beats; w++) begin
      while ($urandom_range(
          99
      ) >= ro_percent) begin
        ro_valid = 1'b0;
        @(negedge clk);
        if (drop_input) return;
      end
      ro_valid      = 1'b1;
      ro_data       = bag.words[w];
      ro_beat       = w[2:0];
      ro_last       = (w == bag.beats - 1);
      ro_bank       = bag.bank;
      ro_table      = bag.table_index;
      ro_mode       = bag.mode;
      ro_beats      = bag.beats;
      ro_cause      = bag.cause;
      ro_count      = bag.count;
      ro_recip_addr = 10'(bag.count - 1);
      ro_emb_addr   = {bag.emb_line, 6'd0};
      ro_stat_addr  = {bag.stat_word, 2'd0};
      ro_job_last   = bag.job_last;
      do begin
        @(posedge clk);
        if (ro_valid && !ro_ready) stall_cycles++;
        @(negedge clk);
        if (drop_input) begin
          ro_valid = 1'b0;
          return;
        end
      end while (!ro_fired);
      ro_valid = 1'b0;
    end
  endtask

  // The readout source drops its word after the abort edge, as the pool does.
  always @(posedge clk) begin
    if (abort) drop_input <= 1'b1;
    ro_fired <= ro_valid && ro_ready;
    cycle_count <= cycle_count + 1;
  end

  // OUTPUT MONITOR
  always @(posedge clk) begin
    // a beat taken in the abort cycle belongs to the dropped work
    if (rst_n && !abort && wq_valid && wq_ready) begin
      beat_t beat;
      beats_seen++;
      checks++;
      if (expected.size() == 0) begin
        $error("beat with no bag expected: data %h", wq_data);
        errors++;
      end else begin
        beat = expected.pop_front();
        if (wq_data !== beat.data) begin
          $error("beat data %h, expected %h", wq_data, beat.data);
          errors++;
        end
        if (wq_first !== beat.first || wq_last !== beat.last) begin
          $error("framing first %b last %b, expected %b %b", wq_first, wq_last, beat.first,
                 beat.last);
          errors++;
        end
        if (wq_bank !== beat.bank || wq_beats !== beat.beats || wq_job_last !== beat.job_last ||
            wq_emb_addr !== beat.emb_addr || wq_stat_addr !== beat.stat_addr) begin
          $error("bag fields %b %0d %b %h %h, expected %b %0d %b %h %h", wq_bank, wq_beats,
                 wq_job_last, wq_emb_addr, wq_stat_addr, beat.bank, beat.beats, beat.job_last,
                 beat.emb_addr, beat.stat_addr);
          errors++;
        end
        if (beat.last && wq_status !== beat.status) begin
          $error("status word %h, expected %h", wq_status, beat.status);
          errors++;
        end
      end
    end
    if (wq_valid && !wq_ready) backpressure_cycles++;
  end

  initial begin
    wq_ready = 1'b0;
    forever begin
      @(negedge clk);
      wq_ready = ($urandom_range(99) < wq_percent);
    end
  end

  // PHASES
  task automatic wait_drained();
    int guard;
    guard = 0;
    while (expected.size() != 0 || !idle) begin
      @(negedge clk);
      guard++;
      if (guard > 20000) $fatal(1, "no drain: %0d beats outstanding", expected.size());
    end
  endtask

  task automatic fill_tables();
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < TABLES; index++) begin
        @(negedge clk);
        drive_table_write(bank[0], index);
      end
    end
    @(negedge clk);
    tbl_wr_valid = 1'b0;
  endtask

  task automatic run_random(int bags, int only_bank, int mode_pick);
    bag_item bag;
    for (int b = 0; b < bags && !stop_traffic; b++) begin
      bag = new();
      if (!bag.randomize()) $fatal(1, "randomize failed");
      if (only_bank >= 0) bag.bank = only_bank[0];
      if (mode_pick >= 0) bag.mode = mode_pick[1:0];
      bag.post_randomize();
      drive_bag(bag);
    end
  endtask

  // Every mean divisor from 1 to 1,024, one bag each.
  task automatic run_mean_sweep();
    bag_item bag;
    for (int n = 1; n <= 1024; n++) begin
      bag = new();
      if (!bag.randomize()) $fatal(1, "randomize failed");
      bag.bank = 1'b0;
      bag.mode = `VD_MODE_MEAN;
      bag.cause = 8'h00;
      bag.count = n[10:0];
      bag.beats = 1;
      bag.lane_style = 3;
      bag.post_randomize();
      drive_bag(bag);
    end
  endtask

  // Back-to-back sum bags of eight words with a ready writer.
  task automatic run_throughput();
    bag_item bag;
    int start;
    int beats;
    ro_percent = 100;
    wq_percent = 100;
    beats = 0;
    start = cycle_count;
    for (int b = 0; b < 16; b++) begin
      bag = new();
      if (!bag.randomize()) $fatal(1, "randomize failed");
      bag.bank  = 1'b1;
      bag.mode  = `VD_MODE_SUM;
      bag.beats = 8;
      bag.post_randomize();
      beats += 16;
      drive_bag(bag);
    end
    wait_drained();
    if ((cycle_count - start) > beats + 40) begin
      $error("%0d beats took %0d cycles", beats, cycle_count - start);
      errors++;
    end
    checks++;
  endtask

  // Abort at a random point of a stream, after which nothing of the old bags may come out.
  task automatic run_abort();
    stop_traffic = 1'b0;
    fork
      run_random(40, 0, -1);
      begin
        repeat ($urandom_range(200, 1)) @(negedge clk);
        abort = 1'b1;
        stop_traffic = 1'b1;
        @(negedge clk);
        abort = 1'b0;
        expected.delete();
        aborts++;
      end
    join
    ro_valid = 1'b0;
    drop_input = 1'b0;
    stop_traffic = 1'b0;
    repeat (2) @(negedge clk);
    checks++;
    if (!idle || wq_valid) begin
      $error("not idle after abort: idle %b wq_valid %b", idle, wq_valid);
      errors++;
    end
  endtask

  // MAIN
  initial begin
    rst_n = 1'b0;
    abort = 1'b0;
    ro_valid = 1'b0;
    ro_data = '0;
    ro_beat = '0;
    ro_last = 1'b0;
    ro_bank = 1'b0;
    ro_table = '0;
    ro_mode = '0;
    ro_beats = '0;
    ro_cause = '0;
    ro_count = '0;
    ro_recip_addr = '0;
    ro_emb_addr = '0;
    ro_stat_addr = '0;
    ro_job_last = 1'b0;
    allow_table_bank = '{0, 0};
    drop_input = 1'b0;
    stop_traffic = 1'b0;
    table_writer_on = 1'b0;
    ro_percent = 100;
    wq_percent = 100;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    fill_tables();

    // every mode on both banks, tables fixed
    ro_percent = 80;
    wq_percent = 70;
    run_random(BAGS_PER_PHASE, -1, -1);
    wait_drained();

    // mean divisors from 1 to 1,024
    ro_percent = 100;
    wq_percent = 90;
    run_mean_sweep();
    wait_drained();

    // one bank in use while the other is rewritten
    for (int phase = 0; phase < RANDOM_PHASES; phase++) begin
      allow_table_bank[1-phase%2] = 1'b1;
      table_writer_on = 1'b1;
      ro_percent = $urandom_range(100, 30);
      wq_percent = $urandom_range(100, 20);
      run_random(BAGS_PER_PHASE / 2, phase % 2, phase % 4);
      run_random(BAGS_PER_PHASE / 2, phase % 2, -1);
      wait_drained();
      allow_table_bank = '{0, 0};
      table_writer_on  = 1'b0;
      @(negedge clk);
      tbl_wr_valid = 1'b0;
    end

    run_throughput();

    // aborts in traffic
    for (int a = 0; a < 6; a++) begin
      ro_percent = $urandom_range(100, 50);
      wq_percent = $urandom_range(100, 10);
      run_abort();
      run_random(20, -1, -1);
      wait_drained();
    end

    // report
    $display("bags %0d, beats %0d, checks %0d, saturated lanes %0d in %0d bags", bags_sent,
             beats_seen, checks, saturated_lanes, bags_with_sat);
    $display("backpressure %0d, input stalls %0d, aborts %0d", backpressure_cycles, stall_cycles,
             aborts);
    for (int n = 1; n <= 1024; n++) begin
      if (!mean_seen[n]) begin
        $error("mean divisor %0d never used", n);
        errors++;
        break;
      end
    end
    if (!shift_seen[0] || !shift_seen[31]) begin
      $error("shift 0 or 31 never used");
      errors++;
    end
    if (!corner_mult_seen[0] || !corner_mult_seen[1]) begin
      $error("multiplier corners never used");
      errors++;
    end
    if (saturated_lanes == 0 || backpressure_cycles == 0 || aborts == 0) begin
      $error("saturation, backpressure or abort never seen");
      errors++;
    end
    if (checks == 0) begin
      $error("no checks ran");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
