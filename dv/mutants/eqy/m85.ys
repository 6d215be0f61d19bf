read_slang -I rtl rtl/vd_ram_sp.v rtl/vd_tile_wbuf.v rtl/vd_tile_ctrl.v dv/mutants/eqy/m85_seen.sv --top m85_seen -G TILE_DIM=8
prep -top m85_seen
flatten
rename m85_seen gold
design -stash gold
read_slang -I rtl rtl/vd_ram_sp.v build/m85/rtl/vd_tile_wbuf.v rtl/vd_tile_ctrl.v dv/mutants/eqy/m85_seen.sv --top m85_seen -G TILE_DIM=8
prep -top m85_seen
flatten
rename m85_seen gate
# the mutant's registers and their fan-out are left unpaired
cd gate
rename u_wbuf.err_reg u_wbuf.err_reg_mutant
rename u_wbuf.weights_err u_wbuf.weights_err_mutant
rename u_ctrl.weights_err u_ctrl.weights_err_mutant
rename weights_err weights_err_mutant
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
read_slang -I rtl rtl/vd_ram_sp.v rtl/vd_tile_wbuf.v rtl/vd_tile_ctrl.v dv/mutants/eqy/m85_seen.sv --top m85_seen -G TILE_DIM=16
prep -top m85_seen
flatten
rename m85_seen gold
design -stash gold
read_slang -I rtl rtl/vd_ram_sp.v build/m85/rtl/vd_tile_wbuf.v rtl/vd_tile_ctrl.v dv/mutants/eqy/m85_seen.sv --top m85_seen -G TILE_DIM=16
prep -top m85_seen
flatten
rename m85_seen gate
cd gate
rename u_wbuf.err_reg u_wbuf.err_reg_mutant
rename u_wbuf.weights_err u_wbuf.weights_err_mutant
rename u_ctrl.weights_err u_ctrl.weights_err_mutant
rename weights_err weights_err_mutant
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
