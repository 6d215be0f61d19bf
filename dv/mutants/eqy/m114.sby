[tasks]
td16
td8

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
td16: read_slang -D FORMAL vd_tile_ctrl.v m114_check.sv --top m114_check -G TILE_DIM=16
td8: read_slang -D FORMAL vd_tile_ctrl.v m114_check.sv --top m114_check -G TILE_DIM=8
prep -top m114_check

[files]
rtl/vd_tile_ctrl.v
dv/mutants/eqy/m114_check.sv
