[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D FORMAL vd_fifo.v vd_ram_1r1w.v vd_fetch_stream.v vd_fetch_check.v vd_fetch_emit.v vd_fetch_varint.v vd_fetch.v m52_check.sv --top m52_check
hierarchy -top m52_check
cutpoint vd_fetch/u_ids vd_fetch/u_varint vd_fetch/u_weights vd_fetch_check/u_features
prep -top m52_check

[files]
rtl/vd_defines.vh
rtl/vd_fifo.v
rtl/vd_ram_1r1w.v
rtl/vd_fetch_stream.v
rtl/vd_fetch_check.v
rtl/vd_fetch_emit.v
rtl/vd_fetch_varint.v
rtl/vd_fetch.v
dv/mutants/eqy/m52_check.sv
