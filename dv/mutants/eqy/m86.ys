read_verilog -I rtl rtl/vd_beat_arb.v
# The top level without the cache ties the hit port as this wrapper does, with the row's
# mutated value chosen by MUTANT (0 for none).
read_verilog -I rtl <<EOT
`include "vd_defines.vh"
module tied_arb #(
    parameter MUTANT = 0
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     abort,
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
    output wire                     hb_ready,
    output wire                     pb_valid,
    input  wire                     pb_ready,
    output wire [   `VD_SLOT_W-1:0] pb_slot,
    output wire [    `VD_GEN_W-1:0] pb_gen,
    output wire [   `VD_BEAT_W-1:0] pb_beat,
    output wire [`VD_ROWDATA_W-1:0] pb_data,
    output wire [    `VD_WGT_W-1:0] pb_weight,
    output wire [   `VD_MODE_W-1:0] pb_mode,
    output wire [  `VD_CAUSE_W-1:0] pb_cause,
    output wire                     pb_last
);
  vd_beat_arb u_beat_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .abort    (abort),
      .wb_valid (wb_valid),
      .wb_ready (wb_ready),
      .wb_slot  (wb_slot),
      .wb_gen   (wb_gen),
      .wb_beat  (wb_beat),
      .wb_data  (wb_data),
      .wb_weight(wb_weight),
      .wb_mode  (wb_mode),
      .wb_fmt   (wb_fmt),
      .wb_frac  (wb_frac),
      .wb_qhdr  (wb_qhdr),
      .wb_cause (wb_cause),
      .wb_last  (wb_last),
      .hb_valid (1'b0),
      .hb_ready (hb_ready),
      .hb_slot  ({`VD_SLOT_W{1'b0}}),
      .hb_gen   ({`VD_GEN_W{1'b0}}),
      .hb_beat  ({`VD_BEAT_W{1'b0}}),
      .hb_data  ({`VD_ROWDATA_W{1'b0}}),
      .hb_weight(MUTANT == 86 ? {`VD_WGT_W{1'b1}} : {`VD_WGT_W{1'b0}}),
      .hb_mode  (MUTANT == 88 ? {`VD_MODE_W{1'b1}} : {`VD_MODE_W{1'b0}}),
      .hb_fmt   ({`VD_FMT_W{1'b0}}),
      .hb_frac  ({`VD_FRAC_W{1'b0}}),
      .hb_qhdr  ({`VD_QHDR_W{1'b0}}),
      .hb_cause ({`VD_CAUSE_W{1'b0}}),
      .hb_last  (MUTANT == 87 ? 1'b1 : 1'b0),
      .pb_valid (pb_valid),
      .pb_ready (pb_ready),
      .pb_slot  (pb_slot),
      .pb_gen   (pb_gen),
      .pb_beat  (pb_beat),
      .pb_data  (pb_data),
      .pb_weight(pb_weight),
      .pb_mode  (pb_mode),
      .pb_cause (pb_cause),
      .pb_last  (pb_last)
  );
endmodule
EOT
design -stash source

# ONE PROOF A ROW
design -copy-from source -as tied_arb tied_arb
design -copy-from source -as vd_beat_arb vd_beat_arb
chparam -set MUTANT 0 tied_arb
hierarchy -top tied_arb
proc
flatten
rename -top gold
design -stash gold

design -copy-from source -as tied_arb tied_arb
design -copy-from source -as vd_beat_arb vd_beat_arb
chparam -set MUTANT 86 tied_arb
hierarchy -top tied_arb
proc
flatten
rename -top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
opt_clean -purge
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
design -reset

design -copy-from source -as tied_arb tied_arb
design -copy-from source -as vd_beat_arb vd_beat_arb
chparam -set MUTANT 87 tied_arb
hierarchy -top tied_arb
proc
flatten
rename -top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
opt_clean -purge
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
design -reset

design -copy-from source -as tied_arb tied_arb
design -copy-from source -as vd_beat_arb vd_beat_arb
chparam -set MUTANT 88 tied_arb
hierarchy -top tied_arb
proc
flatten
rename -top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
opt_clean -purge
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
design -reset
