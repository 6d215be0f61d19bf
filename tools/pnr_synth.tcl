# ARGUMENTS
# Parameters and defines are lists of name=value words; macro libraries come last.
lassign $argv top file_list sdc_file settings out_dir threads parameters defines macro_libs
source $settings
set reports $out_dir/reports
file mkdir $reports

# FILE LIST
# Lines are files, +incdir+, +define+ and -f of a further list
set rtl_files {}
set include_dirs {}
set list_defines {}
proc read_file_list {path} {
  upvar rtl_files rtl_files include_dirs include_dirs list_defines list_defines
  set channel [open $path r]
  set lines [split [read $channel] "\n"]
  close $channel
  foreach line $lines {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[string match "+incdir+*" $line]} {
      foreach dir [split [string range $line 8 end] "+"] {
        if {$dir ne ""} {
          lappend include_dirs $dir
        }
      }
    } elseif {[string match "+define+*" $line]} {
      foreach define [split [string range $line 8 end] "+"] {
        if {$define ne ""} {
          lappend list_defines $define
        }
      }
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      read_file_list $nested
    } else {
      lappend rtl_files $line
    }
  }
}
read_file_list $file_list
set defines [concat $list_defines $defines]

# MACROS
# Macro libraries are names or patterns in the platform's library folder
set macro_files {}
foreach pattern $macro_libs {
  set matches [lsort [glob -nocomplain -directory $lib_dir $pattern]]
  if {![llength $matches]} {
    error "no macro library matches $pattern"
  }
  lappend macro_files {*}$matches
}

# SETUP
set_thread_count $threads
read_liberty [concat $lib_files $macro_files]
read_lef $lef_files
set_dont_use $dont_use_cells
set_memory_limit $memory_max_bits
set_reset_inputs $reset_port
set_design_rules -same_polarity -no_loops

set read_options [list -top $top -boxes_by_parameters]
foreach dir $include_dirs {
  lappend read_options -include $dir
}
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
foreach define $defines {
  lappend read_options -define $define
}
if {![llength $macro_libs]} {
  foreach module $blackbox_modules {
    lappend read_options -blackbox $module
  }
}
read_rtl {*}$read_options $rtl_files
read_sdc $sdc_file

# SYNTHESIS
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v

# REPORTS
report_results > $reports/results.rpt
report_estimate -path_count 4 > $reports/estimate.rpt
report_cell_usage > $reports/cells.rpt
