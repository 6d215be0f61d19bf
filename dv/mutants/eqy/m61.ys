read_verilog -I rtl rtl/vd_fifo.v rtl/vd_inter_rd.v
prep -top vd_inter_rd
flatten
rename vd_inter_rd gold
design -stash gold
read_verilog -I rtl rtl/vd_fifo.v build/m61/rtl/vd_inter_rd.v
prep -top vd_inter_rd
flatten
rename vd_inter_rd gate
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
