[gold]
read_verilog -I rtl rtl/vd_seq.v rtl/vd_ram_1r1w.v rtl/vd_fifo.v
prep -top vd_seq
memory_map

[gate]
read_verilog -I rtl build/m16/rtl/vd_seq.v rtl/vd_ram_1r1w.v rtl/vd_fifo.v
prep -top vd_seq
memory_map

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
