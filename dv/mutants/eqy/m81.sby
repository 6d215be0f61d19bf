# Mutant 81's watchdog against the unchanged one at 256 reads, run from the repository root
# (about a minute):
#   mkdir -p build/m81 && cp -r rtl build/m81/
#   python3 scripts/mutants/mutate.py apply --table dv/mutants/table.tsv --root build/m81 81
#   sed 's/^module vd_mshr_expire /module vd_mshr_expire_mutant /' \
#     build/m81/rtl/vd_mshr_expire.v > build/m81/vd_mshr_expire_mutant.v
#   TMPDIR=/tmp sby -f --prefix build/m81_sby dv/mutants/eqy/m81.sby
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
