[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I rtl vd_mshr_expire.v vd_mshr_expire_mutant.v m81_miter.sv --top m81_miter -G NUM_READS=256
prep -top m81_miter
memory_map
opt -fast

[files]
rtl/vd_defines.vh
rtl/vd_mshr_expire.v
build/m81/vd_mshr_expire_mutant.v
dv/mutants/eqy/m81_miter.sv
