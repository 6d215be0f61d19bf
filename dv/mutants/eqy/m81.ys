# Mutant 81 against the unchanged miss tracker, run from the repository root (about three
# minutes):
#   mkdir -p build/m81 && cp -r rtl build/m81/
#   python3 scripts/mutants/mutate.py apply --table dv/mutants/table.tsv --root build/m81 81
#   TMPDIR=/tmp yosys -q dv/mutants/eqy/m81.ys
# The watchdog's enable differs only in the cycle after reset, when the prescaler is empty and
# no read is outstanding. The wrapper (m81_seen.sv) adds the enable outside that state, the
# mutant's enable, count and tick are renamed so that they are not paired, and the wrapper's
# flag and every output of the tracker must be proved equal. Identical RAMs are merged by
# equiv_struct, which holds only once their inputs are proved equal, and they are left out of
# the induction. The tracker is proved at the smallest corner's 32 reads only.
read_slang -I rtl rtl/vd_fifo.v rtl/vd_ram_1r1w.v rtl/vd_mshr_queue.v rtl/vd_mshr_cam.v rtl/vd_mshr_walk.v rtl/vd_mshr.v rtl/vd_mshr_expire.v dv/mutants/eqy/m81_seen.sv --top m81_seen -G NUM_READS=32
prep -top m81_seen
flatten
rename m81_seen gold
design -stash gold
read_slang -I rtl rtl/vd_fifo.v rtl/vd_ram_1r1w.v rtl/vd_mshr_queue.v rtl/vd_mshr_cam.v rtl/vd_mshr_walk.v rtl/vd_mshr.v build/m81/rtl/vd_mshr_expire.v dv/mutants/eqy/m81_seen.sv --top m81_seen -G NUM_READS=32
prep -top m81_seen
flatten
rename m81_seen gate
cd gate
rename u_mshr.u_expire.enable_reg u_mshr.u_expire.enable_reg_mutant
rename u_mshr.u_expire.counted u_mshr.u_expire.counted_mutant
rename u_mshr.u_expire.tick u_mshr.u_expire.tick_mutant
cd ..
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple -seq 2
equiv_induct -seq 2 equiv/* equiv/t:$mem_v2 %d
equiv_status -assert
design -reset
