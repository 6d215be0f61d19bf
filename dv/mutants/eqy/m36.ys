# Mutant 36 against the unchanged fill unit, run from the repository root (44 s of CPU time for
# both sizes):
#   mkdir -p build/m36 && cp -r rtl build/m36/
#   python3 scripts/mutants/mutate.py apply --table dv/mutants/table.tsv --root build/m36 36
#   TMPDIR=/tmp yosys -q dv/mutants/eqy/m36.ys
# The two loops differ only in a candidate index that repeats the first one of the window, so
# every register and output is proved equal one step ahead from equal registers, without
# induction. The memories are not mapped, because the whole fill table as flops ran the SAT
# solver out of memory, and equiv_struct merges each pair once its inputs are proved equal.
# Both set widths of the top level are proved (64 and 256 KB). The script fails on mutants 89
# and 92, which the tests kill.
read_slang -I rtl rtl/vd_ram_1r1w.v rtl/vd_cache_fill.v --top vd_cache_fill -G WORD_W=8
prep -top vd_cache_fill
flatten
rename vd_cache_fill gold
design -stash gold
read_slang -I rtl rtl/vd_ram_1r1w.v build/m36/rtl/vd_cache_fill.v --top vd_cache_fill -G WORD_W=8
prep -top vd_cache_fill
flatten
rename vd_cache_fill gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_status -assert
design -reset
read_slang -I rtl rtl/vd_ram_1r1w.v rtl/vd_cache_fill.v --top vd_cache_fill -G WORD_W=10
prep -top vd_cache_fill
flatten
rename vd_cache_fill gold
design -stash gold
read_slang -I rtl rtl/vd_ram_1r1w.v build/m36/rtl/vd_cache_fill.v --top vd_cache_fill -G WORD_W=10
prep -top vd_cache_fill
flatten
rename vd_cache_fill gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_status -assert
design -reset
