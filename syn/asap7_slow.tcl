# PLATFORM
# The layout's flow sets PLATFORM_DIR. Otherwise the platform is taken from FLOW_HOME, or from
# the installed flow as the layout scripts do.
if {[info exists ::env(PLATFORM_DIR)]} {
  set platform_dir $::env(PLATFORM_DIR)
} elseif {[info exists ::env(FLOW_HOME)] && $::env(FLOW_HOME) ne ""} {
  set platform_dir $::env(FLOW_HOME)/platforms/asap7
} else {
  set platform_dir /opt/orfs/flow/platforms/asap7
}
if {![file isdirectory $platform_dir]} {
  error "no ASAP7 platform in $platform_dir"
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
# The layout build's file list defines VD_RAM_MACROS, and its RAM wrappers then hold grids of
# the kit's SRAM and register file macros, read here as cells. Otherwise the wrappers stay
# black boxes.
set macro_names {
  fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34
  fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
}
set macro_cell_pattern fake*
if {[info exists rtl_defines] && "VD_RAM_MACROS" in $rtl_defines} {
  set blackbox_modules {}
  set macro_lib_files {}
  set macro_lef_files {}
  foreach macro $macro_names {
    lappend macro_lib_files $lib_dir/$macro.lib
    lappend macro_lef_files $platform_dir/lef/$macro.lef
  }
} else {
  set blackbox_modules {vd_ram_1r1w vd_ram_1r1w_mask vd_ram_sp}
}

# FIFOs are built from flops in arrays of at most 4,096 bits, so a larger array is a RAM
# written outside its wrapper and stops the run.
set memory_max_bits 4096

# RESET
set reset_port rst_n
