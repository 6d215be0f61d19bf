[options]
mode prove
depth 1
timeout 540

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL vd_fifo.v vd_ram_1r1w.v vd_seq.v vd_seq_formal.sv --top vd_seq_formal
prep -top vd_seq_formal
memory_map
opt -fast
setundef -anyseq

[files]
rtl/vd_defines.vh
rtl/vd_fifo.v
rtl/vd_ram_1r1w.v
rtl/vd_seq.v
dv/formal/vd_seq_formal.sv
