# Mutant 50 against the unchanged read arbiter, run from the repository root:
#   mkdir -p build/m50 && cp -r rtl build/m50/
#   python3 scripts/mutants/mutate.py apply --table dv/mutants/table.tsv --root build/m50 50
#   TMPDIR=/tmp yosys -q dv/mutants/eqy/m50.ys
# The default port number is read only when no port at or above the pointer requests.
# The arbiter is proved with the port count of the top level. The mutated default is
# renamed so that it is not matched by name, and only the outputs must agree.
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
