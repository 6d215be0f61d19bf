[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL vd_fifo.v vd_fetch_varint.v m117_check.sv --top m117_check
prep -top m117_check
memory_map
opt -fast

[files]
rtl/vd_defines.vh
rtl/vd_fifo.v
rtl/vd_fetch_varint.v
dv/mutants/eqy/m117_check.sv
