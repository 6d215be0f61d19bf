// Two-stage key match of row requests against the open miss entries.
`include "vd_defines.vh"

module vd_mshr_cam #(
    parameter NUM_READS     = 256,
    parameter INDEX_W       = $clog2(NUM_READS),
    parameter NODE_W        = $clog2(2 * NUM_READS),
    parameter ENTRY_COUNT_W = $clog2(NUM_READS + 1),
    parameter NODE_COUNT_W  = $clog2(2 * NUM_READS + 1),
    parameter KEY_W         = 1 + `VD_TBL_W + `VD_ROW_W,
    parameter TAG_W         = 2,
    parameter FILL_W        = 1
) (
    input wire clk,
    input wire rst_n,
    input wire abort,

    // Request at the head of the input buffer
    input  wire                   req_valid,
    output wire                   req_pop,
    input  wire [      KEY_W-1:0] req_key,
    input  wire [ `VD_SLOT_W-1:0] req_slot,
    input  wire [  `VD_GEN_W-1:0] req_gen,
    input  wire [ `VD_ADDR_W-1:0] req_addr,
    input  wire                   req_port,
    input  wire [`VD_BEATS_W-1:0] req_beats,
    input  wire [  `VD_WGT_W-1:0] req_weight,
    input  wire [ `VD_MODE_W-1:0] req_mode,
    input  wire [  `VD_FMT_W-1:0] req_fmt,
    input  wire [ `VD_FRAC_W-1:0] req_frac,
    input  wire [     FILL_W-1:0] req_fill,    // carried to the allocation, never compared

    // Entry table
    input wire [      NUM_READS-1:0] entry_open,
    input wire [NUM_READS*KEY_W-1:0] entry_key,
    input wire [NUM_READS*TAG_W-1:0] entry_tag,
    input wire                       beat_valid,  // beat taken by the walker this cycle
    input wire [        INDEX_W-1:0] beat_entry,

    // Free lists and credits
    input wire                     free_entry_valid,
    input wire [      INDEX_W-1:0] free_entry,
    input wire [ENTRY_COUNT_W-1:0] free_entry_count,
    input wire                     free_node_valid,
    input wire [       NODE_W-1:0] free_node,
    input wire [ NODE_COUNT_W-1:0] free_node_count,
    input wire                     oldest_valid,
    input wire [   `VD_SLOT_W-1:0] oldest_slot,
    input wire                     ar_queue_ready,

    // Stage 2 outcome
    output wire                   alloc,
    output wire                   append,
    output wire [    INDEX_W-1:0] target,
    output wire [    INDEX_W-1:0] hit_index,  // target of an append
    output wire [     NODE_W-1:0] node,
    output wire [      KEY_W-1:0] s2_key,
    output wire [ `VD_SLOT_W-1:0] s2_slot,
    output wire [  `VD_GEN_W-1:0] s2_gen,
    output wire [ `VD_ADDR_W-1:0] s2_addr,
    output wire                   s2_port,
    output wire [`VD_BEATS_W-1:0] s2_beats,
    output wire [  `VD_WGT_W-1:0] s2_weight,
    output wire [ `VD_MODE_W-1:0] s2_mode,
    output wire [  `VD_FMT_W-1:0] s2_fmt,
    output wire [ `VD_FRAC_W-1:0] s2_frac,
    output wire [     FILL_W-1:0] s2_fill,
    output wire                   busy
);

  localparam [ENTRY_COUNT_W-1:0] ENTRY_RESERVE = `VD_CREDIT_RESERVE;
  localparam [NODE_COUNT_W-1:0] NODE_RESERVE = `VD_CREDIT_RESERVE;
  localparam [NUM_READS-1:0] ONE_HOT_ZERO = 1;

  integer                 entry;

  // STAGE 1 COMPARE
  reg     [NUM_READS-1:0] match;
  reg     [  INDEX_W-1:0] match_index;
  reg     [    TAG_W-1:0] match_tag;
  reg     [    TAG_W-1:0] free_entry_tag;

  always @* begin
    match = {NUM_READS{1'b0}};
    for (entry = 0; entry < NUM_READS; entry = entry + 1) begin
      match[entry] = entry_open[entry] && (entry_key[entry*KEY_W+:KEY_W] == req_key);
    end
  end

  // OR-ing the hits encodes the match, because open entries never share a key.
  always @* begin
    match_index = {INDEX_W{1'b0}};
    match_tag   = {TAG_W{1'b0}};
    for (entry = 0; entry < NUM_READS; entry = entry + 1) begin
      if (match[entry]) begin
        match_index = match_index | entry[INDEX_W-1:0];
        match_tag   = match_tag | entry_tag[entry*TAG_W+:TAG_W];
      end
    end
  end

  always @* begin
    free_entry_tag = {TAG_W{1'b0}};
    for (entry = 0; entry < NUM_READS; entry = entry + 1) begin
      if (free_entry == entry[INDEX_W-1:0]) begin
        free_entry_tag = entry_tag[entry*TAG_W+:TAG_W];
      end
    end
  end

  // STAGE 2 REGISTERS
  reg                   s2_valid_reg;
  reg [      KEY_W-1:0] s2_key_reg;
  reg [ `VD_SLOT_W-1:0] s2_slot_reg;
  reg [  `VD_GEN_W-1:0] s2_gen_reg;
  reg [ `VD_ADDR_W-1:0] s2_addr_reg;
  reg                   s2_port_reg;
  reg [`VD_BEATS_W-1:0] s2_beats_reg;
  reg [  `VD_WGT_W-1:0] s2_weight_reg;
  reg [ `VD_MODE_W-1:0] s2_mode_reg;
  reg [  `VD_FMT_W-1:0] s2_fmt_reg;
  reg [ `VD_FRAC_W-1:0] s2_frac_reg;
  reg [     FILL_W-1:0] s2_fill_reg;
  reg [  NUM_READS-1:0] s2_match_reg;
  reg [    INDEX_W-1:0] s2_index_reg;
  reg [      TAG_W-1:0] s2_tag_reg;

  // STAGE 2 RE-CHECK
  reg [      TAG_W-1:0] tag_now;

  always @* begin
    tag_now = {TAG_W{1'b0}};
    for (entry = 0; entry < NUM_READS; entry = entry + 1) begin
      if (s2_match_reg[entry]) begin
        tag_now = tag_now | entry_tag[entry*TAG_W+:TAG_W];
      end
    end
  end

  // A first beat taken in this cycle closes the entry before the append could join the walk.
  wire still_open = |(s2_match_reg & entry_open);
  wire closing = beat_valid && (beat_entry == s2_index_reg);
  wire hit = still_open && (tag_now == s2_tag_reg) && !closing;

  // CREDIT RESERVE
  wire is_oldest = oldest_valid && (oldest_slot == s2_slot_reg);
  wire node_ok = free_node_valid && ((free_node_count > NODE_RESERVE) || is_oldest);
  wire entry_ok = free_entry_valid && ((free_entry_count > ENTRY_RESERVE) || is_oldest) &&
      ar_queue_ready;

  assign append  = s2_valid_reg && !abort && hit && node_ok;
  assign alloc   = s2_valid_reg && !abort && !hit && entry_ok && node_ok;
  assign req_pop = req_valid && !abort && (!s2_valid_reg || append || alloc);

  // A request one cycle behind an allocation of its key joins the new entry.
  wire bypass = alloc && (s2_key_reg == req_key);

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      s2_valid_reg <= 1'b0;
    end else if (req_pop) begin
      s2_valid_reg <= 1'b1;
    end else if (append || alloc) begin
      s2_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (req_pop) begin
      s2_key_reg    <= req_key;
      s2_slot_reg   <= req_slot;
      s2_gen_reg    <= req_gen;
      s2_addr_reg   <= req_addr;
      s2_port_reg   <= req_port;
      s2_beats_reg  <= req_beats;
      s2_weight_reg <= req_weight;
      s2_mode_reg   <= req_mode;
      s2_fmt_reg    <= req_fmt;
      s2_frac_reg   <= req_frac;
      s2_fill_reg   <= req_fill;
      if (bypass) begin
        s2_match_reg <= ONE_HOT_ZERO << free_entry;
        s2_index_reg <= free_entry;
        s2_tag_reg   <= free_entry_tag + 1'b1;
      end else begin
        s2_match_reg <= match;
        s2_index_reg <= match_index;
        s2_tag_reg   <= match_tag;
      end
    end
  end

  // OUTPUTS
  assign target    = hit ? s2_index_reg : free_entry;
  assign hit_index = s2_index_reg;
  assign node      = free_node;
  assign s2_key    = s2_key_reg;
  assign s2_slot   = s2_slot_reg;
  assign s2_gen    = s2_gen_reg;
  assign s2_addr   = s2_addr_reg;
  assign s2_port   = s2_port_reg;
  assign s2_beats  = s2_beats_reg;
  assign s2_weight = s2_weight_reg;
  assign s2_mode   = s2_mode_reg;
  assign s2_fmt    = s2_fmt_reg;
  assign s2_frac   = s2_frac_reg;
  assign s2_fill   = s2_fill_reg;
  assign busy      = s2_valid_reg;

endmodule
