read_slang -I rtl rtl/vd_fifo.v rtl/vd_ram_1r1w.v rtl/vd_mshr_queue.v rtl/vd_mshr_cam.v rtl/vd_mshr_walk.v rtl/vd_mshr.v rtl/vd_mshr_expire.v dv/mutants/eqy/m81_seen.sv --top m81_seen -G NUM_READS=32
prep -top m81_seen
flatten
rename m81_seen gold
design -stash gold
read_slang -I rtl rtl/vd_fifo.v rtl/vd_ram_1r1w.v rtl/vd_mshr_queue.v rtl/vd_mshr_cam.v rtl/vd_mshr_walk.v rtl/vd_mshr.v build/m81/rtl/vd_mshr_expire.v dv/mutants/eqy/m81_seen.sv --top m81_seen -G NUM_READS=32
prep -top m81_seen
flatten
rename m81_seen gate
# the mutant's registers and their fan-out are left unpaired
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
# RAMs merged by equiv_struct are left out of the induction
equiv_induct -seq 2 equiv/* equiv/t:$mem_v2 %d
equiv_status -assert
design -reset
