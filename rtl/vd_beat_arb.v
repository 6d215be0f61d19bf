// Round-robin merge of walker beats and cache hit beats into the pooling unit.
`include "vd_defines.vh"

module vd_beat_arb (
    input wire clk,
    input wire rst_n,
    // Port name shared by every unit of the top level
    /* verilator lint_off SYMRSVDWORD */
    input wire abort,
    /* verilator lint_on SYMRSVDWORD */

    // Walker beats
    input  wire                     wb_valid,
    output wire                     wb_ready,
    input  wire [   `VD_SLOT_W-1:0] wb_slot,
    input  wire [    `VD_GEN_W-1:0] wb_gen,
    input  wire [   `VD_BEAT_W-1:0] wb_beat,
    input  wire [`VD_ROWDATA_W-1:0] wb_data,
    input  wire [    `VD_WGT_W-1:0] wb_weight,
    input  wire [   `VD_MODE_W-1:0] wb_mode,
    input  wire [    `VD_FMT_W-1:0] wb_fmt,
    input  wire [   `VD_FRAC_W-1:0] wb_frac,
    input  wire [   `VD_QHDR_W-1:0] wb_qhdr,
    input  wire [  `VD_CAUSE_W-1:0] wb_cause,
    input  wire                     wb_last,

    // Cache hit beats
    input  wire                     hb_valid,
    output wire                     hb_ready,
    input  wire [   `VD_SLOT_W-1:0] hb_slot,
    input  wire [    `VD_GEN_W-1:0] hb_gen,
    input  wire [   `VD_BEAT_W-1:0] hb_beat,
    input  wire [`VD_ROWDATA_W-1:0] hb_data,
    input  wire [    `VD_WGT_W-1:0] hb_weight,
    input  wire [   `VD_MODE_W-1:0] hb_mode,
    input  wire [    `VD_FMT_W-1:0] hb_fmt,
    input  wire [   `VD_FRAC_W-1:0] hb_frac,
    input  wire [   `VD_QHDR_W-1:0] hb_qhdr,
    input  wire [  `VD_CAUSE_W-1:0] hb_cause,
    input  wire                     hb_last,

    // To the pooling unit
    output wire                     pb_valid,
    input  wire                     pb_ready,
    output wire [   `VD_SLOT_W-1:0] pb_slot,
    output wire [    `VD_GEN_W-1:0] pb_gen,
    output wire [   `VD_BEAT_W-1:0] pb_beat,
    output wire [`VD_ROWDATA_W-1:0] pb_data,
    output wire [    `VD_WGT_W-1:0] pb_weight,
    output wire [   `VD_MODE_W-1:0] pb_mode,
    output wire [    `VD_FMT_W-1:0] pb_fmt,
    output wire [   `VD_FRAC_W-1:0] pb_frac,
    output wire [   `VD_QHDR_W-1:0] pb_qhdr,
    output wire [  `VD_CAUSE_W-1:0] pb_cause,
    output wire                     pb_last
);

  // GRANT
  // A stalled offer keeps its source while that source still offers, so the pool sees a stable
  // beat. Otherwise the side that did not move last goes first. Sources may withdraw an offer
  // at an abort, which releases the hold.
  reg  prefer_hit_reg;
  reg  held_reg;
  reg  held_hit_reg;

  wire held = held_reg && (held_hit_reg ? hb_valid : wb_valid);
  wire pick_hit = held ? held_hit_reg : (hb_valid && (!wb_valid || prefer_hit_reg));

  assign pb_valid = wb_valid || hb_valid;
  assign wb_ready = pb_ready && !pick_hit;
  assign hb_ready = pb_ready && pick_hit;

  wire pb_fire = pb_valid && pb_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      prefer_hit_reg <= 1'b0;
      held_reg       <= 1'b0;
      held_hit_reg   <= 1'b0;
    end else begin
      if (pb_fire) begin
        prefer_hit_reg <= !pick_hit;
      end
      held_reg     <= pb_valid && !pb_ready && !abort;
      held_hit_reg <= pick_hit;
    end
  end

  // BEAT MUX
  assign pb_slot   = pick_hit ? hb_slot : wb_slot;
  assign pb_gen    = pick_hit ? hb_gen : wb_gen;
  assign pb_beat   = pick_hit ? hb_beat : wb_beat;
  assign pb_data   = pick_hit ? hb_data : wb_data;
  assign pb_weight = pick_hit ? hb_weight : wb_weight;
  assign pb_mode   = pick_hit ? hb_mode : wb_mode;
  assign pb_fmt    = pick_hit ? hb_fmt : wb_fmt;
  assign pb_frac   = pick_hit ? hb_frac : wb_frac;
  assign pb_qhdr   = pick_hit ? hb_qhdr : wb_qhdr;
  assign pb_cause  = pick_hit ? hb_cause : wb_cause;
  assign pb_last   = pick_hit ? hb_last : wb_last;

endmodule
