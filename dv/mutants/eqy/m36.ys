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
# Memories stay unmapped, because the fill table as flops ran the SAT solver out of memory.
# equiv_struct merges each pair once its inputs are proved equal.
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
