[tasks]
cache256
cache64
cache0

[options]
mode prove
depth 30

[engines]
smtbmc yices

[script]
cache256: read_slang -D FORMAL -D M151_CACHE_KB=256 vd_fifo.v vd_ram_1r1w.v vd_mul64.v vd_hash.v m151_check.sv --top m151_check
cache64: read_slang -D FORMAL -D M151_CACHE_KB=64 vd_fifo.v vd_ram_1r1w.v vd_mul64.v vd_hash.v m151_check.sv --top m151_check
cache0: read_slang -D FORMAL -D M151_CACHE_KB=0 vd_fifo.v vd_ram_1r1w.v vd_mul64.v vd_hash.v m151_check.sv --top m151_check
prep -top m151_check
memory_map
opt -fast

[files]
rtl/vd_defines.vh
rtl/vd_fifo.v
rtl/vd_ram_1r1w.v
rtl/vd_mul64.v
build/m151/rtl/vd_hash.v
dv/mutants/eqy/m151_check.sv
