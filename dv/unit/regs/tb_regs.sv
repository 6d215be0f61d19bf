// Unit testbench for the register file and its AXI4-Lite slave.
`include "vd_defines.vh"

// The models mix int arithmetic with vectors of the design on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_regs #(
    parameter NUM_SLOTS = 64,
    parameter NUM_READS = 256,
    parameter CACHE_KB  = 256,
    parameter TILE_DIM  = 16,
    parameter ROW_PORTS = 2
);

  localparam WATCHDOG_CYCLES = 400000;
  localparam NUM_WORDS = 1024;
  localparam MAX_DELAY = 3;

  // JOB RESULTS
  localparam RESULT_OK = 0;
  localparam RESULT_BAGS_BAD = 1;
  localparam RESULT_BAD_DESC = 2;
  localparam RESULT_DESC_FETCH = 3;
  localparam RESULT_WRITE_ERR = 4;

  // REGISTER OFFSETS
  localparam REG_ID = 'h000;
  localparam REG_CONFIG0 = 'h004;
  localparam REG_CONFIG1 = 'h008;
  localparam REG_VERSION = 'h00C;
  localparam REG_CONTROL = 'h010;
  localparam REG_STATUS = 'h014;
  localparam REG_RING_BASE_LO = 'h018;
  localparam REG_RING_BASE_HI = 'h01C;
  localparam REG_RING_LOG2 = 'h020;
  localparam REG_DOORBELL = 'h024;
  localparam REG_CONSUMER = 'h028;
  localparam REG_INT_STATUS = 'h02C;
  localparam REG_INT_ENABLE = 'h030;
  localparam REG_COAL_COUNT = 'h034;
  localparam REG_COAL_TIMER = 'h038;
  localparam REG_WDOG_CYCLES = 'h03C;
  localparam REG_CNT_BUSY = 'h040;
  localparam REG_CNT_ROW_AR = 'h044;
  localparam REG_CNT_ROW_BEATS = 'h048;
  localparam REG_CNT_MERGES = 'h04C;
  localparam REG_CNT_BAGS = 'h050;
  localparam REG_CNT_JOBS = 'h054;
  localparam REG_CNT_ITEMS = 'h058;
  localparam REG_CNT_ROW_HOLD = 'h05C;
  localparam REG_CNT_CACHE_HIT = 'h060;
  localparam REG_CNT_CACHE_MISS = 'h064;
  localparam REG_CNT_CACHE_FILL = 'h068;
  localparam REG_CNT_CACHE_EVICT = 'h06C;
  localparam REG_CNT_CACHE_FLUSH = 'h070;
  localparam REG_CNT_TILE_STALL = 'h074;
  localparam REG_CNT_SAMPLES = 'h078;
  localparam REG_ERR_BAD_LEN = 'h080;
  localparam REG_ERR_BAD_OFFSETS = 'h084;
  localparam REG_ERR_BAD_TABLE = 'h088;
  localparam REG_ERR_RANGE = 'h08C;
  localparam REG_ERR_FETCH = 'h090;
  localparam REG_ERR_ROW = 'h094;
  localparam REG_ERR_TIMEOUT = 'h098;
  localparam REG_ERR_BAD_DESC = 'h09C;
  localparam REG_ERR_DESC_FETCH = 'h0A0;
  localparam REG_ERR_WRITE = 'h0A4;
  localparam REG_ERR_SAT = 'h0A8;
  localparam REG_ERR_RECORD = 'h0AC;
  localparam REG_ERR_INTER_SAT = 'h0B0;
  localparam REG_ERR_QPARAM = 'h0B4;
  localparam REG_CNT_DQ_CLAMP = 'h0B8;
  localparam REG_CNT_ROW1_AR = 'h0C0;
  localparam REG_CNT_ROW1_BEATS = 'h0C4;
  localparam REG_CNT_ROW1_HOLD = 'h0C8;
  localparam REG_CONFIG2 = 'h0CC;

  reg         clk;
  reg         rst_n;

  // AXI4-Lite master
  reg  [11:0] s_axil_awaddr;
  reg  [ 2:0] s_axil_awprot;
  reg         s_axil_awvalid;
  wire        s_axil_awready;
  reg  [31:0] s_axil_wdata;
  reg  [ 3:0] s_axil_wstrb;
  reg         s_axil_wvalid;
  wire        s_axil_wready;
  wire [ 1:0] s_axil_bresp;
  wire        s_axil_bvalid;
  reg         s_axil_bready;
  reg  [11:0] s_axil_araddr;
  reg  [ 2:0] s_axil_arprot;
  reg         s_axil_arvalid;
  wire        s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [ 1:0] s_axil_rresp;
  wire        s_axil_rvalid;
  reg         s_axil_rready;

  // configuration outputs
  wire        cfg_enable;
  wire [63:0] cfg_ring_base;
  wire [ 3:0] cfg_ring_log2;
  wire [15:0] cfg_doorbell;
  wire        cfg_abort_req;
  wire [31:0] cfg_wdog_cycles;

  // command processor state and events
  reg         cmd_busy;
  reg         cmd_aborting;
  reg         cmd_sweep;
  reg         cmd_idle;
  reg  [15:0] cmd_consumer;
  reg         cmd_clr_enable;
  reg         evt_job_valid;
  reg  [ 7:0] evt_job_result;
  reg         evt_abort_done;
  reg         evt_record_err;
  reg         evt_bag_valid;
  reg  [31:0] evt_bag_status;
  reg         evt_item;
  reg         evt_row_ar;
  reg         evt_row_beat;
  reg         evt_row_hold;
  reg         evt_row_ar1;
  reg         evt_row_beat1;
  reg         evt_row_hold1;
  reg         evt_merge;
  reg         evt_expire;
  reg         evt_cache_hit;
  reg         evt_cache_miss;
  reg         evt_cache_fill;
  reg         evt_cache_evict;
  reg         evt_cache_flush;
  reg         evt_tile_stall;
  reg         evt_sample;
  reg  [15:0] evt_sample_sat;
  reg  [ 6:0] evt_dq_clamp;
  wire        irq;

  vd_regs #(
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_READS(NUM_READS),
      .CACHE_KB (CACHE_KB),
      .TILE_DIM (TILE_DIM),
      .ROW_PORTS(ROW_PORTS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_rst_n     (rst_n),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awprot  (s_axil_awprot),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arprot  (s_axil_arprot),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .cfg_enable     (cfg_enable),
      .cfg_ring_base  (cfg_ring_base),
      .cfg_ring_log2  (cfg_ring_log2),
      .cfg_doorbell   (cfg_doorbell),
      .cfg_abort_req  (cfg_abort_req),
      .cfg_wdog_cycles(cfg_wdog_cycles),
      .cmd_busy       (cmd_busy),
      .cmd_aborting   (cmd_aborting),
      .cmd_sweep      (cmd_sweep),
      .cmd_idle       (cmd_idle),
      .cmd_consumer   (cmd_consumer),
      .cmd_clr_enable (cmd_clr_enable),
      .evt_job_valid  (evt_job_valid),
      .evt_job_result (evt_job_result),
      .evt_abort_done (evt_abort_done),
      .evt_record_err (evt_record_err),
      .evt_bag_valid  (evt_bag_valid),
      .evt_bag_status (evt_bag_status),
      .evt_item       (evt_item),
      .evt_row_ar     (evt_row_ar),
      .evt_row_beat   (evt_row_beat),
      .evt_row_hold   (evt_row_hold),
      .evt_row_ar1    (evt_row_ar1),
      .evt_row_beat1  (evt_row_beat1),
      .evt_row_hold1  (evt_row_hold1),
      .evt_merge      (evt_merge),
      .evt_expire     (evt_expire),
      .evt_cache_hit  (evt_cache_hit),
      .evt_cache_miss (evt_cache_miss),
      .evt_cache_fill (evt_cache_fill),
      .evt_cache_evict(evt_cache_evict),
      .evt_cache_flush(evt_cache_flush),
      .evt_tile_stall (evt_tile_stall),
      .evt_sample     (evt_sample),
      .evt_sample_sat (evt_sample_sat),
      .evt_dq_clamp   (evt_dq_clamp),
      .irq            (irq)
  );

  // REFERENCE MODEL
  // Writes land in the model when their B response is taken. A clear that lands earlier in the
  // design leaves a slack on the counters and unknown interrupt bits, which the checks allow.
  class reg_model;
    bit            enable;
    bit     [31:0] ring_lo;
    bit     [31:0] ring_hi;
    bit     [ 3:0] ring_log2;
    bit     [15:0] doorbell;
    bit     [ 3:0] int_status;
    bit     [ 3:0] int_unknown;
    bit     [ 3:0] int_enable;
    bit     [15:0] coal_count;
    bit     [31:0] coal_timer;
    bit     [31:0] wdog;
    bit     [31:0] counts       [NUM_WORDS];
    longint        slack        [NUM_WORDS];
    longint        window_events[NUM_WORDS];
    bit     [ 3:0] window_sets;
    int            pending;
    longint        timer_start;
    int            aborts;

    function new();
      reset();
    endfunction

    function void reset();
      enable      = 0;
      ring_lo     = 0;
      ring_hi     = 0;
      ring_log2   = 0;
      doorbell    = 0;
      int_status  = 0;
      int_unknown = 0;
      int_enable  = 0;
      coal_count  = 1;
      coal_timer  = 0;
      wdog        = 100000;
      pending     = 0;
      timer_start = 0;
      window_sets = 0;
      foreach (counts[i]) begin
        counts[i] = 0;
        slack[i] = 0;
        window_events[i] = 0;
      end
    endfunction

    static function bit is_counter(int word);
      int offset = word * 4;
      bit in_counters = offset >= REG_CNT_BUSY && offset <= REG_CNT_SAMPLES;
      bit in_errors = offset >= REG_ERR_BAD_LEN && offset <= REG_CNT_DQ_CLAMP;
      bit in_row1 = offset >= REG_CNT_ROW1_AR && offset <= REG_CNT_ROW1_HOLD;
      return in_counters || in_errors || in_row1;
    endfunction

    static function bit [31:0] merge(bit [31:0] old_value, bit [31:0] data, bit [3:0] strb);
      bit [31:0] result = old_value;
      for (int b = 0; b < 4; b++) if (strb[b]) result[b*8+:8] = data[b*8+:8];
      return result;
    endfunction

    // value of a register in the current cycle, with the state inputs of that cycle
    function bit [31:0] read(bit [11:0] address, bit [4:0] state, bit [15:0] consumer);
      int word = address[11:2];
      case (word * 4)
        REG_ID: return 32'h5644454D;
        REG_CONFIG0: return {NUM_SLOTS[15:0], NUM_READS[15:0]};
        REG_CONFIG1: return {8'd32, TILE_DIM[7:0], CACHE_KB[15:0]};
        REG_CONFIG2: return ROW_PORTS;
        REG_VERSION: return 32'h00010300;
        REG_CONTROL: return {31'd0, enable};
        REG_STATUS: return {27'd0, enable, state[3:0]};
        REG_RING_BASE_LO: return ring_lo & 32'hFFFF_FF80;
        REG_RING_BASE_HI: return ring_hi;
        REG_RING_LOG2: return {28'd0, ring_log2};
        REG_DOORBELL: return {16'd0, doorbell};
        REG_CONSUMER: return {16'd0, consumer};
        REG_INT_STATUS: return {28'd0, int_status};
        REG_INT_ENABLE: return {28'd0, int_enable};
        REG_COAL_COUNT: return {16'd0, coal_count};
        REG_COAL_TIMER: return coal_timer;
        REG_WDOG_CYCLES: return wdog;
        default: begin
          if (is_counter(word)) return counts[word];
          return 0;
        end
      endcase
    endfunction

    function void write(bit [11:0] address, bit [31:0] data, bit [3:0] strb);
      int word = address[11:2];
      case (word * 4)
        REG_CONTROL: begin
          if (strb[0]) begin
            enable = data[0];
            if (data[1]) aborts++;
            if (data[2]) begin
              foreach (counts[i]) begin
                if (is_counter(i)) begin
                  counts[i] = 0;
                  slack[i]  = window_events[i];
                end
              end
            end
          end
        end
        REG_RING_BASE_LO: ring_lo = merge(ring_lo, data, strb) & 32'hFFFF_FF80;
        REG_RING_BASE_HI: ring_hi = merge(ring_hi, data, strb);
        REG_RING_LOG2: if (strb[0]) ring_log2 = data[3:0];
        REG_DOORBELL: doorbell = merge({16'd0, doorbell}, data, strb);
        REG_INT_STATUS: begin
          if (strb[0]) begin
            int_status  = int_status & ~data[3:0];
            int_unknown = (int_unknown & ~data[3:0]) | (window_sets & data[3:0]);
          end
        end
        REG_INT_ENABLE: if (strb[0]) int_enable = data[3:0];
        REG_COAL_COUNT: coal_count = merge({16'd0, coal_count}, data, strb);
        REG_COAL_TIMER: coal_timer = merge(coal_timer, data, strb);
        REG_WDOG_CYCLES: wdog = merge(wdog, data, strb);
        default: ;
      endcase
    endfunction

    function void count(int offset, longint amount, bit window);
      counts[offset/4] += amount;
      if (window) window_events[offset/4] += amount;
    endfunction

    // one clock edge: the events of the cycle that ends
    function void step(longint cycle, bit window, bit busy, bit row_ar, bit row_beat,
                       bit merge_event, bit bag_valid, bit [31:0] bag_status, bit job_valid,
                       bit [7:0] job_result, bit item, bit row_hold, bit abort_done, bit record_err,
                       bit [6:0] unit_events, bit [15:0] sample_sat, bit [6:0] dq_clamp,
                       bit [2:0] row1_events);
      bit [3:0] sets;
      bit job_done;
      int limit;
      count(REG_CNT_BUSY, busy, window);
      count(REG_CNT_ROW_AR, row_ar, window);
      count(REG_CNT_ROW_BEATS, row_beat, window);
      count(REG_CNT_MERGES, merge_event, window);
      count(REG_CNT_BAGS, bag_valid, window);
      count(REG_CNT_JOBS, job_valid, window);
      count(REG_CNT_ITEMS, item, window);
      count(REG_CNT_ROW_HOLD, row_hold, window);

      // cache hit, miss, fill, evict, flush, tile stall and sample, one counter each from 0x60
      for (int unit_event = 0; unit_event < 7; unit_event++) begin
        count(REG_CNT_CACHE_HIT + 4 * unit_event, unit_events[unit_event], window);
      end
      for (int cause = 0; cause < 7; cause++) begin
        count(REG_ERR_BAD_LEN + 4 * cause, bag_valid && bag_status[cause], window);
      end
      count(REG_ERR_BAD_DESC, job_valid && job_result == RESULT_BAD_DESC, window);
      count(REG_ERR_DESC_FETCH, job_valid && job_result == RESULT_DESC_FETCH, window);
      count(REG_ERR_WRITE, job_valid && job_result == RESULT_WRITE_ERR, window);
      count(REG_ERR_SAT, bag_valid ? bag_status[31:16] : 0, window);
      count(REG_ERR_RECORD, record_err, window);
      count(REG_ERR_INTER_SAT, unit_events[6] ? sample_sat : 0, window);
      count(REG_ERR_QPARAM, bag_valid && bag_status[7], window);
      count(REG_CNT_DQ_CLAMP, dq_clamp, window);

      // AR, beat and hold of row port 1, which a one-port build ignores
      if (ROW_PORTS == 2) begin
        count(REG_CNT_ROW1_AR, row1_events[0], window);
        count(REG_CNT_ROW1_BEATS, row1_events[1], window);
        count(REG_CNT_ROW1_HOLD, row1_events[2], window);
      end

      // coalescing
      limit = (coal_count == 0) ? 1 : coal_count;
      job_done = 0;
      if (job_valid) begin
        pending++;
        if (pending >= limit) job_done = 1;
        else if (pending == 1) timer_start = cycle;
      end
      if (!job_done && pending > 0 && coal_timer != 0 && cycle >= timer_start + coal_timer) begin
        job_done = 1;
      end
      if (job_done) pending = 0;

      sets = {
        record_err,
        abort_done,
        job_valid && job_result != RESULT_OK && job_result != RESULT_BAGS_BAD,
        job_done
      };
      int_status |= sets;
      if (window) window_sets |= sets;
      else int_unknown &= ~sets;
    endfunction

    function void open_window();
      foreach (window_events[i]) window_events[i] = 0;
      window_sets = 0;
    endfunction
  endclass

  reg_model model;
  int errors;
  int checks;
  longint cycle;

  // CLOCK AND WATCHDOG
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // MONITOR
  typedef struct {
    bit [11:0] address;
    bit [31:0] value;
    bit [31:0] mask;
    longint    slack;
  } read_expect_t;

  read_expect_t        reads_expected                                           [$];
  bit                  aw_seen;
  bit                  w_seen;
  bit                  window_open;
  bit           [11:0] write_address;
  bit           [31:0] write_data;
  bit           [ 3:0] write_strb;
  longint              last_commit;
  int                  abort_pulses;
  int                  reads_done;
  int                  counter_reads_with_slack;
  int                  same_cycle_checks;
  int                  after_write_checks;
  bit                  sample_pending;
  bit           [11:0] sample_address;
  bit                  sample_override;  // the next read expects override_value
  bit           [31:0] override_value;
  int                  irq_checks;
  bit           [ 3:0] prev_status;
  bit           [ 3:0] prev_enable;
  bit           [ 3:0] prev_unknown;
  bit                  prev_quiet;

  task automatic fail(string text);
    $error("%0d: %s", cycle, text);
    errors++;
  endtask

  // The outputs are registered, so they are low from the first edge that samples reset.
  bit rst_sampled_low = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (rst_sampled_low && (s_axil_awready || s_axil_wready || s_axil_arready ||
                              s_axil_bvalid || s_axil_rvalid)) begin
        fail("a ready or valid is high during reset");
      end
      rst_sampled_low = 1;
      checks++;
    end else begin
      read_expect_t expect_read;
      bit quiet;
      rst_sampled_low = 0;

      // configuration outputs and the interrupt line, checked away from writes
      quiet = !window_open && (cycle > last_commit + 2);
      if (quiet) begin
        checks++;
        if (cfg_enable !== model.enable) fail("cfg_enable differs");
        if (cfg_ring_base !== {model.ring_hi, model.ring_lo & 32'hFFFF_FF80}) begin
          fail("cfg_ring_base differs");
        end
        if (cfg_ring_log2 !== model.ring_log2) fail("cfg_ring_log2 differs");
        if (cfg_doorbell !== model.doorbell) fail("cfg_doorbell differs");
        if (cfg_wdog_cycles !== model.wdog) fail("cfg_wdog_cycles differs");
      end
      if (quiet && prev_quiet && (prev_unknown & prev_enable) == 0) begin
        irq_checks++;
        if (irq !== |(prev_status & prev_enable)) begin
          fail($sformatf("irq %b, status %b enable %b", irq, prev_status, prev_enable));
        end
      end
      prev_status  = model.int_status;
      prev_enable  = model.int_enable;
      prev_unknown = model.int_unknown;
      prev_quiet   = quiet;

      // reads: expected value is the one of the cycle after the read is accepted
      if (sample_pending) begin
        expect_read.address = sample_address;
        expect_read.value =
            model.read(sample_address, {cmd_idle, cmd_sweep, cmd_aborting, cmd_busy}, cmd_consumer);
        expect_read.mask = 32'hFFFF_FFFF;
        expect_read.slack = 0;
        if (sample_address[11:2] == (REG_INT_STATUS >> 2))
          expect_read.mask = ~{28'd0, model.int_unknown};
        if (reg_model::is_counter(sample_address[11:2])) begin
          expect_read.slack = model.slack[sample_address[11:2]];
        end
        if (sample_override) begin
          expect_read.value = override_value;
          expect_read.mask  = 32'hFFFF_FFFF;
          expect_read.slack = 0;
          sample_override   = 0;
        end
        reads_expected.push_back(expect_read);
      end
      sample_pending = s_axil_arvalid && s_axil_arready;
      if (sample_pending) begin
        sample_address = s_axil_araddr;
        if (s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready) begin
          same_cycle_checks++;
        end
      end
      if (s_axil_rvalid && s_axil_rready) begin
        if (reads_expected.size() == 0) begin
          fail("read data without a request");
        end else begin
          expect_read = reads_expected.pop_front();
          checks++;
          reads_done++;
          if (expect_read.slack != 0) begin
            longint difference;
            difference = longint'(s_axil_rdata) - longint'(expect_read.value);
            counter_reads_with_slack++;
            if (difference < 0 || difference > expect_read.slack) begin
              fail($sformatf(
                   "read %03h: %0d, expected %0d to %0d",
                   expect_read.address,
                   s_axil_rdata,
                   expect_read.value,
                   expect_read.value + expect_read.slack
                   ));
            end
          end else if ((s_axil_rdata & expect_read.mask) !== (expect_read.value & expect_read.mask))
          begin
            fail($sformatf(
                 "read %03h: %08h, expected %08h (mask %08h)",
                 expect_read.address,
                 s_axil_rdata,
                 expect_read.value,
                 expect_read.mask
                 ));
          end
          if (s_axil_rresp !== 2'b00) fail("read response not OKAY");
        end
      end

      // writes open a window at their first handshake and land at the B handshake
      if (s_axil_awvalid && s_axil_awready) begin
        if (aw_seen) fail("second AW before the B response");
        aw_seen = 1;
        write_address = s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        if (w_seen) fail("second W before the B response");
        w_seen = 1;
        write_data = s_axil_wdata;
        write_strb = s_axil_wstrb;
      end
      if ((aw_seen || w_seen) && !window_open) begin
        window_open = 1;
        model.open_window();
      end
      if (s_axil_bvalid && !(aw_seen && w_seen)) fail("B response before AW and W");
      if (cfg_abort_req) abort_pulses++;

      model.step(cycle, window_open, cmd_busy, evt_row_ar, evt_row_beat, evt_merge, evt_bag_valid,
                 evt_bag_status, evt_job_valid, evt_job_result, evt_item, evt_row_hold,
                 evt_abort_done, evt_record_err, {
                 evt_sample,
                 evt_tile_stall,
                 evt_cache_flush,
                 evt_cache_evict,
                 evt_cache_fill,
                 evt_cache_miss,
                 evt_cache_hit
                 }, evt_sample_sat, evt_dq_clamp, {evt_row_hold1, evt_row_beat1, evt_row_ar1});
      if (cmd_clr_enable) model.enable = 0;

      if (s_axil_bvalid && s_axil_bready) begin
        if (s_axil_bresp !== 2'b00) fail("write response not OKAY");
        model.write(write_address, write_data, write_strb);
        aw_seen = 0;
        w_seen = 0;
        window_open = 0;
        last_commit = cycle;
      end

    end
    cycle++;
  end

  // DRIVER
  task automatic idle_inputs();
    s_axil_awvalid = 0;
    s_axil_wvalid  = 0;
    s_axil_arvalid = 0;
    s_axil_bready  = 0;
    s_axil_rready  = 0;
    s_axil_awaddr  = 0;
    s_axil_araddr  = 0;
    s_axil_wdata   = 0;
    s_axil_wstrb   = 0;
    s_axil_awprot  = 0;
    s_axil_arprot  = 0;
  endtask

  task automatic write_reg(bit [11:0] address, bit [31:0] data, bit [3:0] strb = 4'hF);
    fork
      begin
        repeat ($urandom_range(MAX_DELAY)) @(negedge clk);
        s_axil_awaddr  = address;
        s_axil_awprot  = $urandom;
        s_axil_awvalid = 1;
        do @(posedge clk); while (!s_axil_awready);
        @(negedge clk) s_axil_awvalid = 0;
        s_axil_awaddr = $urandom;
      end
      begin
        repeat ($urandom_range(MAX_DELAY)) @(negedge clk);
        s_axil_wdata  = data;
        s_axil_wstrb  = strb;
        s_axil_wvalid = 1;
        do @(posedge clk); while (!s_axil_wready);
        @(negedge clk) s_axil_wvalid = 0;
        s_axil_wdata = $urandom;
      end
    join
    s_axil_bready = ($urandom_range(1) == 0);
    while (!(s_axil_bvalid && s_axil_bready)) begin
      @(negedge clk);
      if (!s_axil_bready) s_axil_bready = ($urandom_range(2) == 0);
    end
    @(negedge clk);
    s_axil_bready = 0;
  endtask

  task automatic read_reg(bit [11:0] address);
    repeat ($urandom_range(MAX_DELAY)) @(negedge clk);
    s_axil_araddr  = address;
    s_axil_arprot  = $urandom;
    s_axil_arvalid = 1;
    do @(posedge clk); while (!s_axil_arready);
    @(negedge clk) s_axil_arvalid = 0;
    s_axil_araddr = $urandom;
    s_axil_rready = ($urandom_range(1) == 0);
    while (!(s_axil_rvalid && s_axil_rready)) begin
      @(negedge clk);
      if (!s_axil_rready) s_axil_rready = ($urandom_range(2) == 0);
    end
    @(negedge clk);
    s_axil_rready = 0;
  endtask

  // A read and a write offered together are taken in the same cycle. The write lands in the cycle
  // the read samples, so the read sees the old value.
  task automatic read_and_write(bit [11:0] read_address, bit [11:0] write_address_in,
                                bit [31:0] data, bit [3:0] strb);
    @(negedge clk);
    s_axil_araddr  = read_address;
    s_axil_arvalid = 1;
    s_axil_awaddr  = write_address_in;
    s_axil_awvalid = 1;
    s_axil_wdata   = data;
    s_axil_wstrb   = strb;
    s_axil_wvalid  = 1;
    #1;
    if (!(s_axil_arready && s_axil_awready && s_axil_wready)) fail("slave not ready for both");
    @(negedge clk);
    s_axil_arvalid = 0;
    s_axil_awvalid = 0;
    s_axil_wvalid  = 0;
    s_axil_bready  = 1;
    s_axil_rready  = 1;
    while (s_axil_bvalid || s_axil_rvalid || window_open) @(negedge clk);
    s_axil_bready = 0;
    s_axil_rready = 0;
  endtask

  // AW and W are taken together and the read is offered in the next cycle, so it samples the
  // register after the write has landed and returns the new value.
  task automatic read_after_write(bit [11:0] address, bit [31:0] data);
    @(negedge clk);
    s_axil_awaddr  = address;
    s_axil_awvalid = 1;
    s_axil_wdata   = data;
    s_axil_wstrb   = 4'hF;
    s_axil_wvalid  = 1;
    #1;
    if (!(s_axil_awready && s_axil_wready)) fail("slave not ready for the write");
    @(negedge clk);
    s_axil_awvalid  = 0;
    s_axil_wvalid   = 0;
    s_axil_araddr   = address;
    s_axil_arvalid  = 1;
    sample_override = 1;
    override_value  = data;
    #1;
    if (!s_axil_arready) fail("slave not ready for the read");
    @(negedge clk);
    s_axil_arvalid = 0;
    s_axil_bready  = 1;
    s_axil_rready  = 1;
    while (s_axil_bvalid || s_axil_rvalid || window_open || sample_pending) @(negedge clk);
    s_axil_bready = 0;
    s_axil_rready = 0;
    after_write_checks++;
  endtask

  // EVENT STIMULUS
  int event_percent;
  bit job_events_on;
  bit events_on;
  int jobs_driven;

  task automatic clear_events();
    evt_job_valid   = 0;
    evt_job_result  = 0;
    evt_abort_done  = 0;
    evt_record_err  = 0;
    evt_bag_valid   = 0;
    evt_bag_status  = 0;
    evt_item        = 0;
    evt_row_ar      = 0;
    evt_row_beat    = 0;
    evt_row_hold    = 0;
    evt_row_ar1     = 0;
    evt_row_beat1   = 0;
    evt_row_hold1   = 0;
    evt_merge       = 0;
    evt_expire      = 0;
    evt_cache_hit   = 0;
    evt_cache_miss  = 0;
    evt_cache_fill  = 0;
    evt_cache_evict = 0;
    evt_cache_flush = 0;
    evt_tile_stall  = 0;
    evt_sample      = 0;
    evt_sample_sat  = 0;
    evt_dq_clamp    = 0;
    cmd_clr_enable  = 0;
  endtask

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  always @(negedge clk) begin
    if (events_on) begin
      clear_events();
      cmd_busy        = chance(50);
      cmd_aborting    = chance(20);
      cmd_sweep       = chance(20);
      cmd_idle        = chance(50);
      cmd_consumer    = $urandom;
      evt_item        = chance(event_percent);
      evt_row_ar      = chance(event_percent);
      evt_row_beat    = chance(event_percent);
      evt_row_hold    = chance(event_percent);
      evt_row_ar1     = chance(event_percent);
      evt_row_beat1   = chance(event_percent);
      evt_row_hold1   = chance(event_percent);
      evt_merge       = chance(event_percent);
      evt_expire      = chance(event_percent);
      evt_cache_hit   = chance(event_percent);
      evt_cache_miss  = chance(event_percent);
      evt_cache_fill  = chance(event_percent);
      evt_cache_evict = chance(event_percent);
      evt_cache_flush = chance(event_percent / 4);
      evt_tile_stall  = chance(event_percent);
      evt_sample      = chance(event_percent);

      // a sample's sat field, also when no status word is written, which must add nothing
      evt_sample_sat  = chance(50) ? 16'($urandom_range(200)) : 16'($urandom);
      evt_bag_valid   = chance(event_percent);
      evt_bag_status  = {16'($urandom_range(512)), 8'd0, chance(30) ? 8'($urandom) : 8'd0};

      // a pass clamps few terms or nearly all of them
      evt_dq_clamp    = chance(event_percent) ? 7'($urandom_range(chance(20) ? 64 : 4)) : 7'd0;
      evt_record_err  = chance(event_percent / 4);
      evt_abort_done  = chance(event_percent / 4);
      if (job_events_on && !window_open && cycle > last_commit + 3) begin
        evt_job_valid  = chance(event_percent);
        evt_job_result = $urandom_range(6);
        jobs_driven += evt_job_valid;
      end
    end
  end

  // SEQUENCES
  int mapped[$] = '{
      REG_ID,
      REG_CONFIG0,
      REG_CONFIG1,
      REG_VERSION,
      REG_CONTROL,
      REG_STATUS,
      REG_RING_BASE_LO,
      REG_RING_BASE_HI,
      REG_RING_LOG2,
      REG_DOORBELL,
      REG_CONSUMER,
      REG_INT_STATUS,
      REG_INT_ENABLE,
      REG_COAL_COUNT,
      REG_COAL_TIMER,
      REG_WDOG_CYCLES,
      REG_CNT_BUSY,
      REG_CNT_ROW_AR,
      REG_CNT_ROW_BEATS,
      REG_CNT_MERGES,
      REG_CNT_BAGS,
      REG_CNT_JOBS,
      REG_CNT_ITEMS,
      REG_CNT_ROW_HOLD,
      REG_CNT_CACHE_HIT,
      REG_CNT_CACHE_MISS,
      REG_CNT_CACHE_FILL,
      REG_CNT_CACHE_EVICT,
      REG_CNT_CACHE_FLUSH,
      REG_CNT_TILE_STALL,
      REG_CNT_SAMPLES,
      REG_ERR_BAD_LEN,
      REG_ERR_BAD_OFFSETS,
      REG_ERR_BAD_TABLE,
      REG_ERR_RANGE,
      REG_ERR_FETCH,
      REG_ERR_ROW,
      REG_ERR_TIMEOUT,
      REG_ERR_BAD_DESC,
      REG_ERR_DESC_FETCH,
      REG_ERR_WRITE,
      REG_ERR_SAT,
      REG_ERR_RECORD,
      REG_ERR_INTER_SAT,
      REG_ERR_QPARAM,
      REG_CNT_DQ_CLAMP,
      REG_CNT_ROW1_AR,
      REG_CNT_ROW1_BEATS,
      REG_CNT_ROW1_HOLD,
      REG_CONFIG2
  };

  function automatic bit [11:0] random_address();
    bit [11:0] address;
    if (chance(85)) address = mapped[$urandom_range(mapped.size()-1)];
    else address = {$urandom_range(1023), 2'b00};
    return address | 12'($urandom_range(3));
  endfunction

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 0;
    idle_inputs();
    repeat (cycles) @(negedge clk);
    model.reset();
    aw_seen = 0;
    w_seen = 0;
    window_open = 0;
    reads_expected.delete();
    sample_pending = 0;
    sample_override = 0;
    prev_quiet = 0;
    rst_n = 1;
  endtask

  task automatic check_reset_values();
    for (int word = 0; word < 64; word++) read_reg(word * 4);
    for (int sample = 0; sample < 16; sample ++) read_reg({$urandom_range(1023), 2'b00});
  endtask

  task automatic random_accesses(int count);
    for (int access = 0; access < count; access ++) begin
      bit [11:0] address = random_address();
      if (chance(50)) begin
        bit [31:0] data = $urandom;

        // keep aborts and counter clears rare
        if (address[11:2] == (REG_CONTROL >> 2) && chance(80)) data[2:1] = 0;
        write_reg(address, data, chance(70) ? 4'hF : 4'($urandom));
      end else begin
        read_reg(address);
      end
    end
  endtask

  // registers that read back exactly what a full write stores
  int plain[$] = '{REG_RING_BASE_HI, REG_COAL_TIMER, REG_WDOG_CYCLES};

  task automatic same_cycle_accesses(int count);
    for (int access = 0; access < count; access ++) begin
      bit [11:0] address = mapped[$urandom_range(4, 15)];
      read_and_write(address, address, $urandom & 32'hFFFF_FFF9, 4'hF);
      read_reg(address);
      read_after_write(plain[$urandom_range(plain.size()-1)], $urandom);
    end
  endtask

  task automatic counter_phase(int cycles, int percent);
    event_percent = percent;
    events_on = 1;
    job_events_on = 1;
    repeat (cycles / 8) begin
      int pick = $urandom_range(99);
      if (pick < 75) read_reg(mapped[$urandom_range(16, mapped.size()-1)]);
      else if (pick < 80) write_reg(REG_CONTROL, {29'd0, 1'b1, 1'b0, model.enable});
      else if (pick < 90) read_reg(REG_STATUS);
      else if (pick < 95) read_reg(REG_CONSUMER);
      else read_reg(REG_INT_STATUS);
    end
    events_on = 0;
    job_events_on = 0;
    @(negedge clk);
    clear_events();
    repeat (4) @(negedge clk);
    for (int index = 16; index < mapped.size(); index++) read_reg(mapped[index]);
  endtask

  // Completions one by one, with the expected interrupt checked from outside the model.
  task automatic complete_job(bit [7:0] result);
    while (window_open || cycle <= last_commit + 3) @(negedge clk);
    evt_job_valid  = 1;
    evt_job_result = result;
    @(negedge clk);
    evt_job_valid = 0;
  endtask

  task automatic expect_job_done(bit value, string label);
    @(negedge clk);
    checks++;
    if (model.int_status[0] !== value) fail($sformatf("%s: model JOB_DONE %b", label, value));
    read_reg(REG_INT_STATUS);
  endtask

  task automatic interrupt_phase();
    write_reg(REG_INT_STATUS, 32'hF);
    write_reg(REG_INT_ENABLE, 32'h1);
    write_reg(REG_COAL_COUNT, 32'd3);
    write_reg(REG_COAL_TIMER, 32'd0);
    complete_job(0);
    complete_job(1);
    expect_job_done(0, "two of three");
    complete_job(0);
    expect_job_done(1, "three of three");
    repeat (3) @(negedge clk);
    if (irq !== 1'b1) fail("irq low with JOB_DONE enabled");
    write_reg(REG_INT_STATUS, 32'h1);
    repeat (3) @(negedge clk);
    if (irq !== 1'b0) fail("irq high after W1C");
    read_reg(REG_INT_STATUS);

    // timer
    write_reg(REG_COAL_COUNT, 32'd100);
    write_reg(REG_COAL_TIMER, 32'd40);
    complete_job(0);
    repeat (20) @(negedge clk);
    expect_job_done(0, "timer running");
    repeat (30) @(negedge clk);
    expect_job_done(1, "timer expired");
    write_reg(REG_INT_STATUS, 32'h1);

    // count of zero acts as one, timer off
    write_reg(REG_COAL_COUNT, 32'd0);
    write_reg(REG_COAL_TIMER, 32'd0);
    complete_job(1);
    expect_job_done(1, "count of zero");
    write_reg(REG_INT_STATUS, 32'h1);

    // job errors and the other sources
    write_reg(REG_INT_ENABLE, 32'hE);
    for (int result = 0; result < 7; result++) begin
      complete_job(result);
      read_reg(REG_INT_STATUS);
      write_reg(REG_INT_STATUS, 32'hF);
    end
    @(negedge clk) evt_abort_done = 1;
    @(negedge clk) evt_abort_done = 0;
    @(negedge clk) evt_record_err = 1;
    @(negedge clk) evt_record_err = 0;
    read_reg(REG_INT_STATUS);
    repeat (3) @(negedge clk);
    if (irq !== 1'b1) fail("irq low with ABORT_DONE and RECORD_ERR enabled");
    write_reg(REG_INT_STATUS, 32'h4, 4'h0);
    read_reg(REG_INT_STATUS);
    write_reg(REG_INT_STATUS, 32'hF);
    write_reg(REG_INT_ENABLE, 32'h0);

    // random completions against the model, with W1C writes racing the events
    write_reg(REG_COAL_COUNT, 32'd4);
    write_reg(REG_COAL_TIMER, 32'd25);
    write_reg(REG_INT_ENABLE, 32'hF);
    event_percent = 6;
    events_on = 1;
    job_events_on = 1;
    repeat (300) begin
      if (chance(50)) read_reg(REG_INT_STATUS);
      else write_reg(REG_INT_STATUS, $urandom_range(15));
    end
    events_on = 0;
    job_events_on = 0;
    @(negedge clk);
    clear_events();
  endtask

  task automatic enable_clear_phase();
    write_reg(REG_CONTROL, 32'h1);
    read_reg(REG_CONTROL);
    while (window_open || cycle <= last_commit + 3) @(negedge clk);
    cmd_clr_enable = 1;
    @(negedge clk) cmd_clr_enable = 0;
    read_reg(REG_CONTROL);
    read_reg(REG_STATUS);
    write_reg(REG_CONTROL, 32'h3);
    read_reg(REG_CONTROL);
  endtask

  // A reset in the middle of the run, with every channel offered in the first cycle after it.
  // The readies stay low in that cycle and are high in the next, where all three are taken.
  task automatic mid_reset_phase();
    write_reg(REG_DOORBELL, 32'h1234);
    write_reg(REG_WDOG_CYCLES, 32'h55);
    apply_reset(4);
    s_axil_awaddr  = REG_INT_ENABLE;
    s_axil_awvalid = 1;
    s_axil_wdata   = 32'h5;
    s_axil_wstrb   = 4'hF;
    s_axil_wvalid  = 1;
    s_axil_araddr  = REG_DOORBELL;
    s_axil_arvalid = 1;
    checks += 2;
    #1;
    if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid) begin
      fail("a ready or valid is high in the first cycle after reset");
    end
    @(negedge clk);
    #1;
    if (!(s_axil_awready && s_axil_wready && s_axil_arready)) begin
      fail("slave not accepting in the second cycle after reset");
    end
    @(negedge clk);
    s_axil_awvalid = 0;
    s_axil_wvalid  = 0;
    s_axil_arvalid = 0;
    s_axil_bready  = 1;
    s_axil_rready  = 1;
    while (s_axil_bvalid || s_axil_rvalid || window_open) @(negedge clk);
    s_axil_bready = 0;
    s_axil_rready = 0;
    read_reg(REG_INT_ENABLE);
    read_reg(REG_WDOG_CYCLES);
    read_reg(REG_COAL_COUNT);
  endtask

  // MAIN
  initial begin
    model = new();
    errors = 0;
    checks = 0;
    cycle = 0;
    last_commit = 0;
    abort_pulses = 0;
    events_on = 0;
    job_events_on = 0;
    event_percent = 0;
    cmd_busy = 0;
    cmd_aborting = 0;
    cmd_sweep = 0;
    cmd_idle = 0;
    cmd_consumer = 0;
    clear_events();
    rst_n = 0;
    idle_inputs();
    apply_reset(3);

    check_reset_values();
    random_accesses(600);
    same_cycle_accesses(30);
    counter_phase(6000, 30);
    counter_phase(3000, 90);
    apply_reset(2);
    interrupt_phase();
    enable_clear_phase();
    mid_reset_phase();
    random_accesses(200);
    repeat (10) @(negedge clk);

    $display(
        "checks %0d, reads %0d, with slack %0d, same cycle %0d, after write %0d, irq %0d, aborts %0d",
        checks, reads_done, counter_reads_with_slack, same_cycle_checks, after_write_checks,
        irq_checks, abort_pulses);
    if (reads_expected.size() != 0) fail("reads left without data");
    if (abort_pulses != model.aborts) begin
      fail($sformatf("%0d abort pulses for %0d abort writes", abort_pulses, model.aborts));
    end
    if (reads_done < 1000 || irq_checks < 1000 || same_cycle_checks < 30 ||
        after_write_checks < 30 || model.aborts == 0) begin
      fail("too few checks ran");
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
