# Mutant 36 against the unchanged fill unit, run from the repository root:
#   mkdir -p build/m36 && cp -r rtl build/m36/
#   python3 scripts/mutants/mutate.py apply --table dv/mutants/table.tsv --root build/m36 36
#   TMPDIR=/tmp yosys -q dv/mutants/eqy/m36.ys   (about half a minute)
# The two loops differ only in a candidate index that repeats the first one of the window.
read_verilog -I rtl rtl/vd_ram_1r1w.v rtl/vd_cache_fill.v
prep -top vd_cache_fill
rename vd_cache_fill gold
design -stash gold
read_verilog -I rtl rtl/vd_ram_1r1w.v build/m36/rtl/vd_cache_fill.v
prep -top vd_cache_fill
rename vd_cache_fill gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
memory_map
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
