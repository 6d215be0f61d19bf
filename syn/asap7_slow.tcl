# PLATFORM
if {[info exists ::env(PLATFORM_DIR)]} {
  set platform_dir $::env(PLATFORM_DIR)
} else {
  set platform_dir $::env(FLOW_HOME)/platforms/asap7
}
set lib_dir $platform_dir/lib/NLDM

# SLOW CORNER LIBRARIES
set lib_files [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]

set lef_files [list \
  $platform_dir/lef/asap7_tech_1x_201209.lef \
  $platform_dir/lef/asap7sc7p5t_28_R_1x_220121a.lef]

# Same list as the platform's layout settings, so that repair finds no barred cell.
set dont_use_cells {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# MEMORIES
# RAM wrappers stay as black boxes. No macro of the kit has their shapes with one read
# and one write port, so the RAMs are generated or chosen at floorplanning.
set blackbox_modules {vd_ram_1r1w vd_ram_sp}

# FIFOs are built from flops in arrays of at most 4,096 bits, so a larger array is a RAM
# written outside its wrapper and stops the run.
set memory_max_bits 4096

# RESET
set reset_port rst_n
