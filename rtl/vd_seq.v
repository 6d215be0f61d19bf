// Sequencer giving every bag a slot in order, counting its contributions and retiring it in order.
`include "vd_defines.vh"

module vd_seq #(
    parameter NUM_SLOTS = 64  // 16 to 64
) (
    input  wire                 clk,
    input  wire                 rst_n,
    /* verilator lint_off SYMRSVDWORD */
    // port name shared by every unit of the top level
    input  wire                 abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                 idle,
    output wire [`VD_GEN_W-1:0] cur_gen,

    // bag headers and items
    input  wire                   fq_valid,
    output wire                   fq_ready,
    input  wire                   fq_hdr,
    input  wire                   fq_bank,
    input  wire [  `VD_TBL_W-1:0] fq_table,
    input  wire [ `VD_MODE_W-1:0] fq_mode,
    input  wire [  `VD_FMT_W-1:0] fq_fmt,
    input  wire [ `VD_FRAC_W-1:0] fq_frac,
    input  wire [`VD_BEATS_W-1:0] fq_beats,
    input  wire [`VD_ELEMS_W-1:0] fq_elems,
    input  wire [`VD_CAUSE_W-1:0] fq_cause,
    input  wire [  `VD_LEN_W-1:0] fq_count,
    input  wire [ `VD_ADDR_W-1:0] fq_emb_addr,
    input  wire [ `VD_ADDR_W-1:0] fq_stat_addr,
    input  wire                   fq_job_last,
    input  wire [  `VD_KEY_W-1:0] fq_key,
    input  wire [  `VD_WGT_W-1:0] fq_weight,
    input  wire [`VD_IFLAG_W-1:0] fq_flag,

    // stamped items
    output wire                   hq_valid,
    input  wire                   hq_ready,
    output wire [ `VD_SLOT_W-1:0] hq_slot,
    output wire [  `VD_GEN_W-1:0] hq_gen,
    output wire                   hq_bank,
    output wire [  `VD_TBL_W-1:0] hq_table,
    output wire [ `VD_MODE_W-1:0] hq_mode,
    output wire [  `VD_FMT_W-1:0] hq_fmt,
    output wire [ `VD_FRAC_W-1:0] hq_frac,
    output wire [  `VD_KEY_W-1:0] hq_key,
    output wire [  `VD_WGT_W-1:0] hq_weight,
    output wire [`VD_IFLAG_W-1:0] hq_flag,

    // outcomes without a read
    input wire                   hc_valid,
    input wire [ `VD_SLOT_W-1:0] hc_slot,
    input wire [  `VD_GEN_W-1:0] hc_gen,
    input wire [`VD_CAUSE_W-1:0] hc_cause,
    input wire                   hc_zero,

    // contributions counted by the pool
    input wire                   pc_valid,
    input wire [ `VD_SLOT_W-1:0] pc_slot,
    input wire [  `VD_GEN_W-1:0] pc_gen,
    input wire [`VD_CAUSE_W-1:0] pc_cause,

    // oldest bag
    output wire                  oldest_valid,
    output wire [`VD_SLOT_W-1:0] oldest_slot,

    // retirement
    output wire                   rt_valid,
    input  wire                   rt_ready,
    output wire [ `VD_SLOT_W-1:0] rt_slot,
    output wire                   rt_bank,
    output wire [  `VD_TBL_W-1:0] rt_table,
    output wire [ `VD_MODE_W-1:0] rt_mode,
    output wire [  `VD_FMT_W-1:0] rt_fmt,
    output wire [`VD_BEATS_W-1:0] rt_beats,
    output wire [`VD_ELEMS_W-1:0] rt_elems,
    output wire [`VD_CAUSE_W-1:0] rt_cause,
    output wire [  `VD_LEN_W-1:0] rt_count,
    output wire                   rt_zero_seen,
    output wire [ `VD_ADDR_W-1:0] rt_emb_addr,
    output wire [ `VD_ADDR_W-1:0] rt_stat_addr,
    output wire                   rt_job_last,
    input  wire                   rt_free_valid,
    input  wire [ `VD_SLOT_W-1:0] rt_free_slot
);

  localparam SLOT_AW = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam integer LAST_INDEX = NUM_SLOTS - 1;
  localparam [`VD_SLOT_W-1:0] LAST_SLOT = LAST_INDEX[`VD_SLOT_W-1:0];
  localparam USED_W = `VD_SLOT_W + 1;

  // header fields kept until retirement
  localparam HDR_W = 1 + `VD_TBL_W + `VD_MODE_W + `VD_FMT_W + `VD_BEATS_W + `VD_ELEMS_W +
      `VD_LEN_W + 2 * `VD_ADDR_W + 1;
  localparam RT_W = `VD_SLOT_W + HDR_W + `VD_CAUSE_W + 1;

  // Three entries let a slot launch every cycle while the pool takes one bag a cycle, and a
  // fourth keeps the FIFO a power of two.
  localparam RT_DEPTH = 4;
  localparam RT_COUNT_W = $clog2(RT_DEPTH + 1);

  integer s;

  function [`VD_SLOT_W-1:0] next_slot;
    input [`VD_SLOT_W-1:0] slot;
    begin
      next_slot = (slot == LAST_SLOT) ? {`VD_SLOT_W{1'b0}} : slot + 1'b1;
    end
  endfunction

  function [NUM_SLOTS-1:0] decode;
    input [`VD_SLOT_W-1:0] slot;
    begin
      decode = {{(NUM_SLOTS - 1) {1'b0}}, 1'b1} << slot;
    end
  endfunction

  // GENERATION
  reg [`VD_GEN_W-1:0] cur_gen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_gen_reg <= {`VD_GEN_W{1'b0}};
    end else if (abort) begin
      cur_gen_reg <= cur_gen_reg + 1'b1;
    end
  end

  assign cur_gen = cur_gen_reg;

  // ALLOCATION
  reg  [`VD_SLOT_W-1:0] alloc_ptr_reg;
  reg  [ NUM_SLOTS-1:0] busy_reg;
  reg  [`VD_SLOT_W-1:0] cur_slot_reg;
  reg                   cur_bank_reg;
  reg  [ `VD_TBL_W-1:0] cur_table_reg;
  reg  [`VD_MODE_W-1:0] cur_mode_reg;

  wire [   SLOT_AW-1:0] alloc_index = alloc_ptr_reg[SLOT_AW-1:0];
  wire                  alloc_free = !busy_reg[alloc_index];
  wire                  hdr_accept = fq_valid && fq_ready && fq_hdr;

  assign fq_ready = !abort && (fq_hdr ? alloc_free : hq_ready);

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      alloc_ptr_reg <= {`VD_SLOT_W{1'b0}};
    end else if (hdr_accept) begin
      alloc_ptr_reg <= next_slot(alloc_ptr_reg);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_slot_reg  <= {`VD_SLOT_W{1'b0}};
      cur_bank_reg  <= 1'b0;
      cur_table_reg <= {`VD_TBL_W{1'b0}};
      cur_mode_reg  <= {`VD_MODE_W{1'b0}};
    end else if (hdr_accept) begin
      cur_slot_reg  <= alloc_ptr_reg;
      cur_bank_reg  <= fq_bank;
      cur_table_reg <= fq_table;
      cur_mode_reg  <= fq_mode;
    end
  end

  // ITEM STAMPING
  // Items carry their bag's format and F themselves, so those pass straight through.
  assign hq_valid  = fq_valid && !fq_hdr && !abort;
  assign hq_slot   = cur_slot_reg;
  assign hq_gen    = cur_gen_reg;
  assign hq_bank   = cur_bank_reg;
  assign hq_table  = cur_table_reg;
  assign hq_mode   = cur_mode_reg;
  assign hq_fmt    = fq_fmt;
  assign hq_frac   = fq_frac;
  assign hq_key    = fq_key;
  assign hq_weight = fq_weight;
  assign hq_flag   = fq_flag;

  // CONTRIBUTION REGISTERS
  // Contributions of another generation, or racing the abort, never reach the counters.
  reg                   hc_hit_reg;
  reg [ `VD_SLOT_W-1:0] hc_slot_reg;
  reg [`VD_CAUSE_W-1:0] hc_cause_reg;
  reg                   hc_zero_reg;
  reg                   pc_hit_reg;
  reg [ `VD_SLOT_W-1:0] pc_slot_reg;
  reg [`VD_CAUSE_W-1:0] pc_cause_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      hc_hit_reg <= 1'b0;
      pc_hit_reg <= 1'b0;
    end else begin
      hc_hit_reg <= hc_valid && (hc_gen == cur_gen_reg);
      pc_hit_reg <= pc_valid && (pc_gen == cur_gen_reg);
    end
  end

  always @(posedge clk) begin
    hc_slot_reg  <= hc_slot;
    hc_cause_reg <= hc_cause;
    hc_zero_reg  <= hc_zero;
    pc_slot_reg  <= pc_slot;
    pc_cause_reg <= pc_cause;
  end

  // SLOT COUNTERS
  // A slot counts down from its bag length, and both ports may name it in one cycle.
  reg [  `VD_LEN_W-1:0] remaining_reg[0:NUM_SLOTS-1];
  reg [`VD_CAUSE_W-1:0] cause_reg    [0:NUM_SLOTS-1];
  reg [  NUM_SLOTS-1:0] zero_reg;
  reg [  NUM_SLOTS-1:0] alloc_hits;
  reg [  NUM_SLOTS-1:0] hc_hits;
  reg [  NUM_SLOTS-1:0] pc_hits;
  reg [  NUM_SLOTS-1:0] free_hits;

  always @(*) begin
    alloc_hits = {NUM_SLOTS{hdr_accept}} & decode(alloc_ptr_reg);
    hc_hits    = {NUM_SLOTS{hc_hit_reg}} & decode(hc_slot_reg);
    pc_hits    = {NUM_SLOTS{pc_hit_reg}} & decode(pc_slot_reg);
    free_hits  = {NUM_SLOTS{rt_free_valid}} & decode(rt_free_slot);
  end

  always @(posedge clk) begin
    for (s = 0; s < NUM_SLOTS; s = s + 1) begin
      if (!rst_n) begin
        remaining_reg[s] <= {`VD_LEN_W{1'b0}};
        cause_reg[s]     <= {`VD_CAUSE_W{1'b0}};
        zero_reg[s]      <= 1'b0;
      end else if (alloc_hits[s]) begin
        remaining_reg[s] <= fq_count;
        cause_reg[s]     <= fq_cause;
        zero_reg[s]      <= 1'b0;
      end else begin
        remaining_reg[s] <= remaining_reg[s] - {{(`VD_LEN_W - 1) {1'b0}}, hc_hits[s]} -
            {{(`VD_LEN_W - 1) {1'b0}}, pc_hits[s]};
        cause_reg[s] <= cause_reg[s] | ({`VD_CAUSE_W{hc_hits[s]}} & hc_cause_reg) |
            ({`VD_CAUSE_W{pc_hits[s]}} & pc_cause_reg);
        zero_reg[s] <= zero_reg[s] | (hc_hits[s] && hc_zero_reg);
      end
    end
  end

  // LAUNCH
  // The oldest slot launches once its count is zero, reading its header while the
  // retirement FIFO has room for it.
  reg [`VD_SLOT_W-1:0] launch_ptr_reg;
  reg [USED_W-1:0] unlaunched_reg;
  reg fetch_valid_reg;
  reg [`VD_SLOT_W-1:0] fetch_slot_reg;
  reg [`VD_CAUSE_W-1:0] fetch_cause_reg;
  reg fetch_zero_reg;
  wire [RT_COUNT_W-1:0] rt_count_used;

  wire [SLOT_AW-1:0] launch_index = launch_ptr_reg[SLOT_AW-1:0];
  wire launch_done = (remaining_reg[launch_index] == {`VD_LEN_W{1'b0}});
  wire                   rt_room = ({1'b0, rt_count_used} + {{RT_COUNT_W{1'b0}}, fetch_valid_reg}) <
      RT_DEPTH[RT_COUNT_W:0];
  // Reset gates both enables of the header RAM, so they are known from the first reset edge.
  wire launch = rst_n && (unlaunched_reg != {USED_W{1'b0}}) && launch_done && rt_room;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      launch_ptr_reg  <= {`VD_SLOT_W{1'b0}};
      unlaunched_reg  <= {USED_W{1'b0}};
      fetch_valid_reg <= 1'b0;
    end else begin
      if (launch) begin
        launch_ptr_reg <= next_slot(launch_ptr_reg);
      end
      unlaunched_reg <= unlaunched_reg + {{(USED_W - 1) {1'b0}}, hdr_accept} -
          {{(USED_W - 1) {1'b0}}, launch};
      fetch_valid_reg <= launch;
    end
  end

  always @(posedge clk) begin
    if (launch) begin
      fetch_slot_reg  <= launch_ptr_reg;
      fetch_cause_reg <= cause_reg[launch_index];
      fetch_zero_reg  <= zero_reg[launch_index];
    end
  end

  assign oldest_valid = (unlaunched_reg != {USED_W{1'b0}});
  assign oldest_slot  = launch_ptr_reg;

  // HEADER RAM
  wire [HDR_W-1:0] hdr_wr_data;
  wire [HDR_W-1:0] hdr_rd_data;

  assign hdr_wr_data = {
    fq_bank,
    fq_table,
    fq_mode,
    fq_fmt,
    fq_beats,
    fq_elems,
    fq_count,
    fq_emb_addr,
    fq_stat_addr,
    fq_job_last
  };

  vd_ram_1r1w #(
      .WIDTH(HDR_W),
      .DEPTH(NUM_SLOTS)
  ) u_hdr_ram (
      .clk    (clk),
      .wr_en  (rst_n && hdr_accept),
      .wr_addr(alloc_index),
      .wr_data(hdr_wr_data),
      .rd_en  (launch),
      .rd_addr(launch_index),
      .rd_data(hdr_rd_data)
  );

  // RETIREMENT FIFO
  wire            rt_in_ready;
  wire [RT_W-1:0] rt_in_data;
  wire [RT_W-1:0] rt_out_data;

  assign rt_in_data = {fetch_slot_reg, hdr_rd_data, fetch_cause_reg, fetch_zero_reg};

  vd_fifo #(
      .WIDTH(RT_W),
      .DEPTH(RT_DEPTH)
  ) u_rt_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abort),
      .in_valid (fetch_valid_reg && rt_in_ready),
      .in_ready (rt_in_ready),
      .in_data  (rt_in_data),
      .out_valid(rt_valid),
      .out_ready(rt_ready),
      .out_data (rt_out_data),
      .count    (rt_count_used)
  );

  assign {rt_slot, rt_bank, rt_table, rt_mode, rt_fmt, rt_beats, rt_elems, rt_count, rt_emb_addr,
          rt_stat_addr, rt_job_last, rt_cause, rt_zero_seen} = rt_out_data;

  // SLOT RELEASE
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      busy_reg <= {NUM_SLOTS{1'b0}};
    end else begin
      busy_reg <= (busy_reg | alloc_hits) & ~free_hits;
    end
  end

  assign idle = (busy_reg == {NUM_SLOTS{1'b0}}) && !hc_hit_reg && !pc_hit_reg;

endmodule
