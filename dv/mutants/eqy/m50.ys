read_verilog -I rtl rtl/vd_axi_slice.v rtl/vd_axi_mux.v
chparam -set NUM_PORTS 6 vd_axi_mux
prep -top vd_axi_mux
flatten
rename -top gold
design -stash gold
read_verilog -I rtl rtl/vd_axi_slice.v build/m50/rtl/vd_axi_mux.v
chparam -set NUM_PORTS 6 vd_axi_mux
prep -top vd_axi_mux
flatten
# the mutated default is left unpaired, so only the outputs must agree
cd vd_axi_mux
rename upper_port upper_port_mutant
cd ..
rename -top gate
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
