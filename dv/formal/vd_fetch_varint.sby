[options]
mode prove
depth 2
timeout 540

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL vd_fifo.v vd_fetch_varint.v vd_fetch_varint_formal.sv --top vd_fetch_varint_formal
prep -top vd_fetch_varint_formal
memory_map
opt -fast
setundef -anyseq

[files]
rtl/vd_defines.vh
rtl/vd_fifo.v
rtl/vd_fetch_varint.v
dv/formal/vd_fetch_varint_formal.sv
