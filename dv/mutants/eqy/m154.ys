# Row 154 changes a net that a one-port build does not read. The unchanged multipliers and the
# table RAM are kept as boxes, which equiv_make pairs by name once their inputs are proved equal.
read_slang --keep-hierarchy -I rtl -G ROW_PORTS=1 rtl/vd_fifo.v rtl/vd_ram_1r1w.v rtl/vd_mul64.v rtl/vd_hash.v --top vd_hash
blackbox vd_mul64* vd_ram_1r1w*
prep -top vd_hash
flatten
rename vd_hash gold
design -stash gold
read_slang --keep-hierarchy -I rtl -G ROW_PORTS=1 rtl/vd_fifo.v rtl/vd_ram_1r1w.v rtl/vd_mul64.v build/m154/rtl/vd_hash.v --top vd_hash
blackbox vd_mul64* vd_ram_1r1w*
prep -top vd_hash
flatten
# the mutated net and the loop index are left unpaired, so only the outputs must agree
cd vd_hash
rename port_out port_out_mutant
rename k k_mutant
cd ..
rename vd_hash gate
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
