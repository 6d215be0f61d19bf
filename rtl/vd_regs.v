// Register file with the AXI4-Lite slave, counters and interrupt coalescing.
`include "vd_defines.vh"

module vd_regs #(
    parameter NUM_SLOTS = 64,
    parameter NUM_READS = 256,
    parameter CACHE_KB  = 256,
    parameter TILE_DIM  = 16,
    parameter ROW_PORTS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire port_rst_n, // handshake flops and irq, low while the pin or rst_n is low

    // AXI4-Lite slave
    input  wire [`VD_REG_ADDR_W-1:0] s_axil_awaddr,
    input  wire [               2:0] s_axil_awprot,
    input  wire                      s_axil_awvalid,
    output wire                      s_axil_awready,
    input  wire [              31:0] s_axil_wdata,
    input  wire [               3:0] s_axil_wstrb,
    input  wire                      s_axil_wvalid,
    output wire                      s_axil_wready,
    output wire [               1:0] s_axil_bresp,
    output wire                      s_axil_bvalid,
    input  wire                      s_axil_bready,
    input  wire [`VD_REG_ADDR_W-1:0] s_axil_araddr,
    input  wire [               2:0] s_axil_arprot,
    input  wire                      s_axil_arvalid,
    output wire                      s_axil_arready,
    output wire [              31:0] s_axil_rdata,
    output wire [               1:0] s_axil_rresp,
    output wire                      s_axil_rvalid,
    input  wire                      s_axil_rready,

    // configuration to the command processor
    output wire                      cfg_enable,
    output wire [    `VD_ADDR_W-1:0] cfg_ring_base,
    output wire [               3:0] cfg_ring_log2,
    output wire [`VD_RING_IDX_W-1:0] cfg_doorbell,
    output wire                      cfg_abort_req,
    output wire [              31:0] cfg_wdog_cycles,

    // command processor state
    input wire                      cmd_busy,
    input wire                      cmd_aborting,
    input wire                      cmd_sweep,
    input wire                      cmd_idle,
    input wire [`VD_RING_IDX_W-1:0] cmd_consumer,
    input wire                      cmd_clr_enable,

    // events
    input wire                     evt_job_valid,
    input wire [`VD_JOB_RES_W-1:0] evt_job_result,
    input wire                     evt_abort_done,
    input wire                     evt_record_err,
    input wire                     evt_bag_valid,
    input wire [             31:0] evt_bag_status,
    input wire                     evt_item,
    input wire                     evt_row_ar,
    input wire                     evt_row_beat,
    input wire                     evt_row_hold,
    input wire                     evt_row_ar1,
    input wire                     evt_row_beat1,
    input wire                     evt_row_hold1,
    input wire                     evt_merge,
    input wire                     evt_expire,
    input wire                     evt_cache_hit,
    input wire                     evt_cache_miss,
    input wire                     evt_cache_fill,
    input wire                     evt_cache_evict,
    input wire                     evt_cache_flush,
    input wire                     evt_tile_stall,
    input wire                     evt_sample,
    input wire [             15:0] evt_sample_sat,   // sat field of that status word
    input wire [  `VD_CLAMP_W-1:0] evt_dq_clamp,     // clamped terms of the pool's pass

    output wire irq
);

  localparam WORD_ADDR_W = `VD_REG_ADDR_W - 2;
  localparam COUNT_W = 32;
  localparam COAL_COUNT_W = 16;
  localparam RING_BASE_LSB = 7;

  // counter numbers
  localparam C_BUSY = 0;
  localparam C_ROW_AR = 1;
  localparam C_ROW_BEATS = 2;
  localparam C_MERGES = 3;
  localparam C_BAGS = 4;
  localparam C_JOBS = 5;
  localparam C_ITEMS = 6;
  localparam C_ROW_HOLD = 7;
  localparam C_BAD_LEN = 8;
  localparam C_BAD_OFFSETS = 9;
  localparam C_BAD_TABLE = 10;
  localparam C_RANGE = 11;
  localparam C_FETCH = 12;
  localparam C_ROW_ERR = 13;
  localparam C_TIMEOUT = 14;
  localparam C_BAD_DESC = 15;
  localparam C_DESC_FETCH = 16;
  localparam C_WRITE = 17;
  localparam C_RECORD = 18;
  localparam C_CACHE_HIT = 19;
  localparam C_CACHE_MISS = 20;
  localparam C_CACHE_FILL = 21;
  localparam C_CACHE_EVICT = 22;
  localparam C_CACHE_FLUSH = 23;
  localparam C_TILE_STALL = 24;
  localparam C_SAMPLES = 25;
  localparam C_QPARAM = 26;
  localparam C_BAD_IDS = 27;
  localparam C_ROW1_AR = 28;
  localparam C_ROW1_BEATS = 29;
  localparam C_ROW1_HOLD = 30;
  localparam NUM_EVENTS = 31;

  localparam [31:0] CONFIG0_VALUE = (NUM_SLOTS << 16) | NUM_READS;
  localparam [31:0] CONFIG1_VALUE = (`VD_MAX_FANOUT << 24) | (TILE_DIM << 16) | CACHE_KB;
  localparam [31:0] CONFIG2_VALUE = ROW_PORTS;
  localparam HAS_ROW1 = (ROW_PORTS == 2);

  wire [31:0] ring_lo_merged;
  wire [31:0] doorbell_merged;
  wire [31:0] coal_count_merged;

  // Protection, byte lanes, expiries and the bits above a short field are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_bits = &{1'b0, s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0],
                       s_axil_araddr[1:0], evt_expire, evt_bag_status[15:`VD_CAUSE_W],
                       ring_lo_merged[6:0], doorbell_merged[31:16], coal_count_merged[31:16]};
  /* verilator lint_on UNUSEDSIGNAL */

  // WRITE CHANNEL
  // Ready and valid outputs come straight from flops that reset low, so the slave first accepts
  // in the second cycle after rst_n rises.
  reg aw_full_reg;
  reg [WORD_ADDR_W-1:0] aw_addr_reg;
  reg w_full_reg;
  reg [31:0] w_data_reg;
  reg [3:0] w_strb_reg;
  reg b_valid_reg;
  reg aw_ready_reg;
  reg w_ready_reg;

  wire aw_take = s_axil_awvalid && aw_ready_reg;
  wire w_take = s_axil_wvalid && w_ready_reg;
  wire wr_fire = aw_full_reg && w_full_reg && !b_valid_reg;

  assign s_axil_awready = aw_ready_reg;
  assign s_axil_wready  = w_ready_reg;
  assign s_axil_bvalid  = b_valid_reg;
  assign s_axil_bresp   = `VD_AXI_OKAY;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_full_reg <= 1'b0;
      w_full_reg  <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_full_reg <= 1'b1;
      end else if (wr_fire) begin
        aw_full_reg <= 1'b0;
      end
      if (w_take) begin
        w_full_reg <= 1'b1;
      end else if (wr_fire) begin
        w_full_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!port_rst_n) begin
      b_valid_reg <= 1'b0;
    end else if (wr_fire) begin
      b_valid_reg <= 1'b1;
    end else if (s_axil_bready) begin
      b_valid_reg <= 1'b0;
    end
  end

  // Each ready is the complement of its full flag in the next cycle.
  always @(posedge clk) begin
    if (!port_rst_n) begin
      aw_ready_reg <= 1'b0;
      w_ready_reg  <= 1'b0;
    end else begin
      aw_ready_reg <= !aw_take && (!aw_full_reg || wr_fire);
      w_ready_reg  <= !w_take && (!w_full_reg || wr_fire);
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      aw_addr_reg <= s_axil_awaddr[`VD_REG_ADDR_W-1:2];
    end
    if (w_take) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  // WRITE DECODE
  function [31:0] merge_bytes;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strobes;
    integer byte_index;
    begin
      merge_bytes = old_value;
      for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin
        if (strobes[byte_index]) begin
          merge_bytes[byte_index*8+:8] = new_value[byte_index*8+:8];
        end
      end
    end
  endfunction

  wire [`VD_REG_ADDR_W-1:0] wr_addr = {aw_addr_reg, 2'b00};
  wire                      wr_control = wr_fire && (wr_addr == `VD_REG_CONTROL);
  wire                      wr_ring_lo = wr_fire && (wr_addr == `VD_REG_RING_BASE_LO);
  wire                      wr_ring_hi = wr_fire && (wr_addr == `VD_REG_RING_BASE_HI);
  wire                      wr_ring_log2 = wr_fire && (wr_addr == `VD_REG_RING_LOG2);
  wire                      wr_doorbell = wr_fire && (wr_addr == `VD_REG_DOORBELL);
  wire                      wr_int_status = wr_fire && (wr_addr == `VD_REG_INT_STATUS);
  wire                      wr_int_enable = wr_fire && (wr_addr == `VD_REG_INT_ENABLE);
  wire                      wr_coal_count = wr_fire && (wr_addr == `VD_REG_COAL_COUNT);
  wire                      wr_coal_timer = wr_fire && (wr_addr == `VD_REG_COAL_TIMER);
  wire                      wr_wdog = wr_fire && (wr_addr == `VD_REG_WDOG_CYCLES);

  wire                      ctrl_byte0 = wr_control && w_strb_reg[0];

  // CONFIGURATION REGISTERS
  reg                       enable_reg;
  reg                       abort_req_reg;
  reg                       clr_counters_reg;
  reg  [              31:0] ring_lo_reg;
  reg  [              31:0] ring_hi_reg;
  reg  [               3:0] ring_log2_reg;
  reg  [`VD_RING_IDX_W-1:0] doorbell_reg;
  reg  [     `VD_INT_W-1:0] int_enable_reg;
  reg  [  COAL_COUNT_W-1:0] coal_count_reg;
  reg  [              31:0] coal_timer_reg;
  reg  [              31:0] wdog_reg;


  assign ring_lo_merged = merge_bytes(ring_lo_reg, w_data_reg, w_strb_reg);
  assign doorbell_merged = merge_bytes({16'd0, doorbell_reg}, w_data_reg, w_strb_reg);
  assign coal_count_merged = merge_bytes({16'd0, coal_count_reg}, w_data_reg, w_strb_reg);

  // The abort's own clear wins over a host write of ENABLE in the same cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg       <= 1'b0;
      abort_req_reg    <= 1'b0;
      clr_counters_reg <= 1'b0;
      ring_lo_reg      <= 32'd0;
      ring_hi_reg      <= 32'd0;
      ring_log2_reg    <= 4'd0;
      doorbell_reg     <= {`VD_RING_IDX_W{1'b0}};
      int_enable_reg   <= {`VD_INT_W{1'b0}};
      coal_count_reg   <= 16'd1;
      coal_timer_reg   <= 32'd0;
      wdog_reg         <= `VD_WDOG_DEFAULT;
    end else begin
      if (cmd_clr_enable) begin
        enable_reg <= 1'b0;
      end else if (ctrl_byte0) begin
        enable_reg <= w_data_reg[`VD_CTRL_ENABLE];
      end
      abort_req_reg    <= ctrl_byte0 && w_data_reg[`VD_CTRL_ABORT];
      clr_counters_reg <= ctrl_byte0 && w_data_reg[`VD_CTRL_CLR_COUNTERS];
      if (wr_ring_lo) begin
        ring_lo_reg <= {ring_lo_merged[31:RING_BASE_LSB], {RING_BASE_LSB{1'b0}}};
      end
      if (wr_ring_hi) begin
        ring_hi_reg <= merge_bytes(ring_hi_reg, w_data_reg, w_strb_reg);
      end
      if (wr_ring_log2 && w_strb_reg[0]) begin
        ring_log2_reg <= w_data_reg[3:0];
      end
      if (wr_doorbell) begin
        doorbell_reg <= doorbell_merged[`VD_RING_IDX_W-1:0];
      end
      if (wr_int_enable && w_strb_reg[0]) begin
        int_enable_reg <= w_data_reg[`VD_INT_W-1:0];
      end
      if (wr_coal_count) begin
        coal_count_reg <= coal_count_merged[COAL_COUNT_W-1:0];
      end
      if (wr_coal_timer) begin
        coal_timer_reg <= merge_bytes(coal_timer_reg, w_data_reg, w_strb_reg);
      end
      if (wr_wdog) begin
        wdog_reg <= merge_bytes(wdog_reg, w_data_reg, w_strb_reg);
      end
    end
  end

  assign cfg_enable      = enable_reg;
  assign cfg_abort_req   = abort_req_reg;
  assign cfg_ring_base   = {ring_hi_reg, ring_lo_reg};
  assign cfg_ring_log2   = ring_log2_reg;
  assign cfg_doorbell    = doorbell_reg;
  assign cfg_wdog_cycles = wdog_reg;

  // EVENT COUNTERS
  wire [`VD_CAUSE_W-1:0] bag_cause = evt_bag_status[`VD_SW_CAUSE];
  wire job_bad_desc = evt_job_valid && (evt_job_result == `VD_JOB_BAD_DESC);
  wire job_desc_fetch = evt_job_valid && (evt_job_result == `VD_JOB_DESC_FETCH);
  wire job_write_err = evt_job_valid && (evt_job_result == `VD_JOB_WRITE_ERR);

  reg [NUM_EVENTS-1:0] events;
  reg [COUNT_W-1:0] count_reg[0:NUM_EVENTS-1];
  reg [COUNT_W-1:0] sat_reg;
  // ERR_INTER_SAT is kept as two halves and the carry out of the lower half, which the next
  // cycle adds into the upper half, so the sat field from the interaction output FIFO meets
  // a 16-bit add only. A read adds the pending carry.
  reg [COUNT_W/2-1:0] inter_sat_low_reg;
  reg [COUNT_W/2-1:0] inter_sat_high_reg;
  reg inter_sat_carry_reg;
  wire [COUNT_W/2:0] inter_sat_low_sum = {1'b0, inter_sat_low_reg} +
      {1'b0, evt_sample ? evt_sample_sat : 16'd0};
  wire [COUNT_W-1:0] inter_sat_value = {
    inter_sat_high_reg + {{(COUNT_W / 2 - 1) {1'b0}}, inter_sat_carry_reg}, inter_sat_low_reg
  };

  // CNT_DQ_CLAMP is kept the same way, so the pool's clamp count meets a 16-bit add only.
  reg [COUNT_W/2-1:0] dq_clamp_low_reg;
  reg [COUNT_W/2-1:0] dq_clamp_high_reg;
  reg dq_clamp_carry_reg;
  wire [COUNT_W/2:0] dq_clamp_low_sum = {1'b0, dq_clamp_low_reg} +
      {{(COUNT_W / 2 + 1 - `VD_CLAMP_W) {1'b0}}, evt_dq_clamp};
  wire [COUNT_W-1:0] dq_clamp_value = {
    dq_clamp_high_reg + {{(COUNT_W / 2 - 1) {1'b0}}, dq_clamp_carry_reg}, dq_clamp_low_reg
  };
  integer event_index;

  always @(*) begin
    events                = {NUM_EVENTS{1'b0}};
    events[C_BUSY]        = cmd_busy;
    events[C_ROW_AR]      = evt_row_ar;
    events[C_ROW_BEATS]   = evt_row_beat;
    events[C_MERGES]      = evt_merge;
    events[C_BAGS]        = evt_bag_valid;
    events[C_JOBS]        = evt_job_valid;
    events[C_ITEMS]       = evt_item;
    events[C_ROW_HOLD]    = evt_row_hold;
    events[C_BAD_LEN]     = evt_bag_valid && bag_cause[`VD_CAUSE_BAD_LEN];
    events[C_BAD_OFFSETS] = evt_bag_valid && bag_cause[`VD_CAUSE_BAD_OFFSETS];
    events[C_BAD_TABLE]   = evt_bag_valid && bag_cause[`VD_CAUSE_BAD_TABLE];
    events[C_RANGE]       = evt_bag_valid && bag_cause[`VD_CAUSE_RANGE];
    events[C_FETCH]       = evt_bag_valid && bag_cause[`VD_CAUSE_FETCH];
    events[C_ROW_ERR]     = evt_bag_valid && bag_cause[`VD_CAUSE_ROW_ERR];
    events[C_TIMEOUT]     = evt_bag_valid && bag_cause[`VD_CAUSE_ROW_TIMEOUT];
    events[C_BAD_DESC]    = job_bad_desc;
    events[C_DESC_FETCH]  = job_desc_fetch;
    events[C_WRITE]       = job_write_err;
    events[C_RECORD]      = evt_record_err;
    events[C_CACHE_HIT]   = evt_cache_hit;
    events[C_CACHE_MISS]  = evt_cache_miss;
    events[C_CACHE_FILL]  = evt_cache_fill;
    events[C_CACHE_EVICT] = evt_cache_evict;
    events[C_CACHE_FLUSH] = evt_cache_flush;
    events[C_TILE_STALL]  = evt_tile_stall;
    events[C_SAMPLES]     = evt_sample;
    events[C_QPARAM]      = evt_bag_valid && bag_cause[`VD_CAUSE_ROW_QPARAM];
    events[C_BAD_IDS]     = evt_bag_valid && bag_cause[`VD_CAUSE_BAD_IDS];
    // A one-port build ignores the port-1 events and reads their counters as zero, so synthesis
    // removes those flops.
    events[C_ROW1_AR]     = HAS_ROW1 && evt_row_ar1;
    events[C_ROW1_BEATS]  = HAS_ROW1 && evt_row_beat1;
    events[C_ROW1_HOLD]   = HAS_ROW1 && evt_row_hold1;
  end

  // A clear drops the events of its own cycle.
  always @(posedge clk) begin
    if (!rst_n || clr_counters_reg) begin
      for (event_index = 0; event_index < NUM_EVENTS; event_index = event_index + 1) begin
        count_reg[event_index] <= {COUNT_W{1'b0}};
      end
      sat_reg             <= {COUNT_W{1'b0}};
      inter_sat_low_reg   <= {(COUNT_W / 2) {1'b0}};
      inter_sat_high_reg  <= {(COUNT_W / 2) {1'b0}};
      inter_sat_carry_reg <= 1'b0;
      dq_clamp_low_reg    <= {(COUNT_W / 2) {1'b0}};
      dq_clamp_high_reg   <= {(COUNT_W / 2) {1'b0}};
      dq_clamp_carry_reg  <= 1'b0;
    end else begin
      for (event_index = 0; event_index < NUM_EVENTS; event_index = event_index + 1) begin
        if (events[event_index]) begin
          count_reg[event_index] <= count_reg[event_index] + 1'b1;
        end
      end
      if (evt_bag_valid) begin
        sat_reg <= sat_reg + {16'd0, evt_bag_status[`VD_SW_SAT]};
      end
      {inter_sat_carry_reg, inter_sat_low_reg} <= inter_sat_low_sum;
      inter_sat_high_reg <= inter_sat_high_reg + {{(COUNT_W / 2 - 1) {1'b0}}, inter_sat_carry_reg};
      {dq_clamp_carry_reg, dq_clamp_low_reg} <= dq_clamp_low_sum;
      dq_clamp_high_reg <= dq_clamp_high_reg + {{(COUNT_W / 2 - 1) {1'b0}}, dq_clamp_carry_reg};
    end
  end

  // INTERRUPT COALESCING
  reg [COAL_COUNT_W-1:0] pending_reg;
  reg                    timer_run_reg;
  reg [            31:0] timer_reg;
  reg [COAL_COUNT_W-1:0] coal_limit_reg;

  // COAL_COUNT of 0 acts as 1, and the limit is kept as one less than the count.
  always @(posedge clk) begin
    if (!rst_n) begin
      coal_limit_reg <= {COAL_COUNT_W{1'b0}};
    end else if (coal_count_reg == {COAL_COUNT_W{1'b0}}) begin
      coal_limit_reg <= {COAL_COUNT_W{1'b0}};
    end else begin
      coal_limit_reg <= coal_count_reg - 1'b1;
    end
  end

  wire count_hit = evt_job_valid && (pending_reg >= coal_limit_reg);
  wire timer_hit = timer_run_reg && (coal_timer_reg != 32'd0) && (timer_reg >= coal_timer_reg);
  wire job_done_set = count_hit || timer_hit;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg   <= {COAL_COUNT_W{1'b0}};
      timer_run_reg <= 1'b0;
      timer_reg     <= 32'd0;
    end else if (job_done_set) begin
      pending_reg   <= {COAL_COUNT_W{1'b0}};
      timer_run_reg <= 1'b0;
      timer_reg     <= 32'd0;
    end else begin
      if (evt_job_valid) begin
        pending_reg <= pending_reg + 1'b1;
      end
      if (evt_job_valid && !timer_run_reg) begin
        timer_run_reg <= 1'b1;
        timer_reg     <= 32'd1;
      end else if (timer_run_reg) begin
        timer_reg <= timer_reg + 1'b1;
      end
    end
  end

  // INTERRUPT STATUS
  reg [`VD_INT_W-1:0] int_status_reg;
  reg irq_reg;
  reg [`VD_INT_W-1:0] int_set;
  wire [`VD_INT_W-1:0] int_clear = (wr_int_status && w_strb_reg[0]) ?
      w_data_reg[`VD_INT_W-1:0] : {`VD_INT_W{1'b0}};
  wire job_error = evt_job_valid && (evt_job_result != `VD_JOB_OK) &&
      (evt_job_result != `VD_JOB_BAGS_BAD);

  always @(*) begin
    int_set                     = {`VD_INT_W{1'b0}};
    int_set[`VD_INT_JOB_DONE]   = job_done_set;
    int_set[`VD_INT_JOB_ERROR]  = job_error;
    int_set[`VD_INT_ABORT_DONE] = evt_abort_done;
    int_set[`VD_INT_RECORD_ERR] = evt_record_err;
  end

  // A new event wins over a clear of the same bit.
  always @(posedge clk) begin
    if (!rst_n) begin
      int_status_reg <= {`VD_INT_W{1'b0}};
    end else begin
      int_status_reg <= (int_status_reg & ~int_clear) | int_set;
    end
  end

  always @(posedge clk) begin
    if (!port_rst_n) begin
      irq_reg <= 1'b0;
    end else begin
      irq_reg <= |(int_status_reg & int_enable_reg);
    end
  end

  assign irq = irq_reg;

  // READ CHANNEL
  // The address is registered when AR is accepted, and the registers are sampled in the next
  // cycle, so the read select starts from flops. RVALID follows one cycle after the sample.
  reg                    ar_ready_reg;
  reg  [WORD_ADDR_W-1:0] rd_addr_reg;
  reg                    rd_sample_reg;
  reg                    r_valid_reg;
  reg  [           31:0] r_data_reg;
  reg  [           31:0] read_value;
  wire                   ar_take = s_axil_arvalid && ar_ready_reg;
  wire                   r_valid_next = rd_sample_reg || (r_valid_reg && !s_axil_rready);

  assign s_axil_arready = ar_ready_reg;
  assign s_axil_rvalid  = r_valid_reg;
  assign s_axil_rdata   = r_data_reg;
  assign s_axil_rresp   = `VD_AXI_OKAY;

  always @(*) begin
    read_value = 32'd0;
    case ({
      rd_addr_reg, 2'b00
    })
      `VD_REG_ID:              read_value = `VD_ID_VALUE;
      `VD_REG_CONFIG0:         read_value = CONFIG0_VALUE;
      `VD_REG_CONFIG1:         read_value = CONFIG1_VALUE;
      `VD_REG_CONFIG2:         read_value = CONFIG2_VALUE;
      `VD_REG_VERSION:         read_value = `VD_VERSION_VALUE;
      `VD_REG_CONTROL:         read_value[`VD_CTRL_ENABLE] = enable_reg;
      `VD_REG_STATUS: begin
        read_value[`VD_STAT_BUSY]     = cmd_busy;
        read_value[`VD_STAT_ABORTING] = cmd_aborting;
        read_value[`VD_STAT_SWEEP]    = cmd_sweep;
        read_value[`VD_STAT_IDLE]     = cmd_idle;
        read_value[`VD_STAT_ENABLED]  = enable_reg;
      end
      `VD_REG_RING_BASE_LO:    read_value = ring_lo_reg;
      `VD_REG_RING_BASE_HI:    read_value = ring_hi_reg;
      `VD_REG_RING_LOG2:       read_value[3:0] = ring_log2_reg;
      `VD_REG_DOORBELL:        read_value[`VD_RING_IDX_W-1:0] = doorbell_reg;
      `VD_REG_CONSUMER:        read_value[`VD_RING_IDX_W-1:0] = cmd_consumer;
      `VD_REG_INT_STATUS:      read_value[`VD_INT_W-1:0] = int_status_reg;
      `VD_REG_INT_ENABLE:      read_value[`VD_INT_W-1:0] = int_enable_reg;
      `VD_REG_COAL_COUNT:      read_value[COAL_COUNT_W-1:0] = coal_count_reg;
      `VD_REG_COAL_TIMER:      read_value = coal_timer_reg;
      `VD_REG_WDOG_CYCLES:     read_value = wdog_reg;
      `VD_REG_CNT_BUSY:        read_value = count_reg[C_BUSY];
      `VD_REG_CNT_ROW_AR:      read_value = count_reg[C_ROW_AR];
      `VD_REG_CNT_ROW_BEATS:   read_value = count_reg[C_ROW_BEATS];
      `VD_REG_CNT_MERGES:      read_value = count_reg[C_MERGES];
      `VD_REG_CNT_BAGS:        read_value = count_reg[C_BAGS];
      `VD_REG_CNT_JOBS:        read_value = count_reg[C_JOBS];
      `VD_REG_CNT_ITEMS:       read_value = count_reg[C_ITEMS];
      `VD_REG_CNT_ROW_HOLD:    read_value = count_reg[C_ROW_HOLD];
      `VD_REG_CNT_CACHE_HIT:   read_value = count_reg[C_CACHE_HIT];
      `VD_REG_CNT_CACHE_MISS:  read_value = count_reg[C_CACHE_MISS];
      `VD_REG_CNT_CACHE_FILL:  read_value = count_reg[C_CACHE_FILL];
      `VD_REG_CNT_CACHE_EVICT: read_value = count_reg[C_CACHE_EVICT];
      `VD_REG_CNT_CACHE_FLUSH: read_value = count_reg[C_CACHE_FLUSH];
      `VD_REG_CNT_TILE_STALL:  read_value = count_reg[C_TILE_STALL];
      `VD_REG_CNT_SAMPLES:     read_value = count_reg[C_SAMPLES];
      `VD_REG_ERR_BAD_LEN:     read_value = count_reg[C_BAD_LEN];
      `VD_REG_ERR_BAD_OFFSETS: read_value = count_reg[C_BAD_OFFSETS];
      `VD_REG_ERR_BAD_TABLE:   read_value = count_reg[C_BAD_TABLE];
      `VD_REG_ERR_RANGE:       read_value = count_reg[C_RANGE];
      `VD_REG_ERR_FETCH:       read_value = count_reg[C_FETCH];
      `VD_REG_ERR_ROW:         read_value = count_reg[C_ROW_ERR];
      `VD_REG_ERR_TIMEOUT:     read_value = count_reg[C_TIMEOUT];
      `VD_REG_ERR_BAD_DESC:    read_value = count_reg[C_BAD_DESC];
      `VD_REG_ERR_DESC_FETCH:  read_value = count_reg[C_DESC_FETCH];
      `VD_REG_ERR_WRITE:       read_value = count_reg[C_WRITE];
      `VD_REG_ERR_SAT:         read_value = sat_reg;
      `VD_REG_ERR_RECORD:      read_value = count_reg[C_RECORD];
      `VD_REG_ERR_INTER_SAT:   read_value = inter_sat_value;
      `VD_REG_ERR_QPARAM:      read_value = count_reg[C_QPARAM];
      `VD_REG_CNT_DQ_CLAMP:    read_value = dq_clamp_value;
      `VD_REG_ERR_BAD_IDS:     read_value = count_reg[C_BAD_IDS];
      `VD_REG_CNT_ROW1_AR:     read_value = HAS_ROW1 ? count_reg[C_ROW1_AR] : 32'd0;
      `VD_REG_CNT_ROW1_BEATS:  read_value = HAS_ROW1 ? count_reg[C_ROW1_BEATS] : 32'd0;
      `VD_REG_CNT_ROW1_HOLD:   read_value = HAS_ROW1 ? count_reg[C_ROW1_HOLD] : 32'd0;
      default:                 read_value = 32'd0;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_sample_reg <= 1'b0;
    end else begin
      rd_sample_reg <= ar_take;
    end
  end

  always @(posedge clk) begin
    if (!port_rst_n) begin
      ar_ready_reg <= 1'b0;
      r_valid_reg  <= 1'b0;
    end else begin
      ar_ready_reg <= !ar_take && !rd_sample_reg && !r_valid_next;
      r_valid_reg  <= r_valid_next;
    end
  end

  always @(posedge clk) begin
    if (ar_take) begin
      rd_addr_reg <= s_axil_araddr[`VD_REG_ADDR_W-1:2];
    end
    if (rd_sample_reg) begin
      r_data_reg <= read_value;
    end
  end

endmodule
