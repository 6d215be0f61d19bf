# Mutant 85 against the unchanged weight buffer and scheduler, run from the repository root
# (about two minutes):
#   mkdir -p build/m85 && cp -r rtl build/m85/
#   python3 scripts/mutants/mutate.py apply --table dv/mutants/table.tsv --root build/m85 85
#   TMPDIR=/tmp yosys -q dv/mutants/eqy/m85.ys
# The weight buffer's error flag differs only while the buffer is free, and the scheduler reads
# it only with the weights ready. The wrapper (m85_seen.sv) connects the buffer and the
# scheduler as the tile does, where the flag goes to the scheduler alone, and adds the flag as
# it is live. The mutant's flag and its fan-out are renamed so that they are not paired, and
# the live flag and every output of the two units must be proved equal. The weight RAMs are
# merged by equiv_struct, which holds only once their inputs are proved equal, and they are
# left out of the induction, so their read data is free there. Both tile sizes of the
# specification are proved.
read_slang -I rtl rtl/vd_ram_sp.v rtl/vd_tile_wbuf.v rtl/vd_tile_ctrl.v dv/mutants/eqy/m85_seen.sv --top m85_seen -G TILE_DIM=8
prep -top m85_seen
flatten
rename m85_seen gold
design -stash gold
read_slang -I rtl rtl/vd_ram_sp.v build/m85/rtl/vd_tile_wbuf.v rtl/vd_tile_ctrl.v dv/mutants/eqy/m85_seen.sv --top m85_seen -G TILE_DIM=8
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
