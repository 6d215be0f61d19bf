# ARGUMENTS
lassign $argv top file_list sdc_file settings out_dir threads
set reports $out_dir/reports
file mkdir $reports

# FILE LIST
# Lines are files, +incdir+ folders, +define+ names and -f lists read in place.
proc read_file_list {path files_name dirs_name defines_name} {
  upvar $files_name files $dirs_name include_dirs $defines_name defines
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
          lappend defines $define
        }
      }
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      read_file_list $nested files include_dirs defines
    } else {
      lappend files $line
    }
  }
}
set rtl_files {}
set include_dirs {}
set rtl_defines {}
read_file_list $file_list rtl_files include_dirs rtl_defines

# The settings may choose by the file list's defines ($rtl_defines).
source $settings

# SETUP
set_thread_count $threads
read_liberty $lib_files
read_lef $lef_files
# Macros come after the cells, whose first library sets the units.
if {[info exists macro_lib_files] && [llength $macro_lib_files]} {
  read_liberty $macro_lib_files
  read_lef $macro_lef_files
}
set_dont_use $dont_use_cells
set_memory_limit $memory_max_bits
set_reset_inputs $reset_port
set_design_rules -same_polarity -no_loops

set read_options [list -top $top -boxes_by_parameters]
foreach dir $include_dirs {
  lappend read_options -include $dir
}
foreach define $rtl_defines {
  lappend read_options -define $define
}
foreach module $blackbox_modules {
  lappend read_options -blackbox $module
}
read_rtl {*}$read_options $rtl_files
read_sdc $sdc_file

# SYNTHESIS
synthesize -removed $reports/registers_removed.txt
write_netlist $out_dir/$top.v

# REPORTS
report_results > $reports/results.rpt
report_estimate -path_count 4 > $reports/estimate.rpt
report_cell_usage > $reports/cells.rpt
report_memories > $reports/memories.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $reports/design_rules.rpt
report_checks -path_count 10 -digits 1 > $reports/paths.rpt
report_checks -path_count 100000 -format end -digits 1 > $reports/endpoints.rpt

# RAM BOXES AND MACROS
set boxes [get_cells -filter "ref_name =~ vd_ram_*" *]
set macros {}
if {[info exists macro_cell_pattern]} {
  set macros [get_cells -quiet -filter "ref_name =~ $macro_cell_pattern" *]
}

# SUMMARY HELPERS
proc read_text {path} {
  if {![file exists $path]} {
    return ""
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

proc result_value {text key} {
  if {[regexp -line "^$key (\\S+)" $text -> value]} {
    return $value
  }
  return "none"
}

# One entry a path: start, end, slack, logic levels, largest fan-out, adder cells
proc path_table {text} {
  set rows {}
  foreach block [split [regsub -all {\nEndpoint } "\n$text" "\x01"] "\x01"] {
    if {![regexp {^(\S+), slack ([-\d.]+)} $block -> end slack]} {
      continue
    }
    regexp -line {^Startpoint ([^,\s]+)} $block -> start
    set levels -1
    set fanout 0
    set adders 0
    foreach line [split $block "\n"] {
      if {[regexp {^\s+[-\d.]+\s+[-\d.]+\s+[v^]\s+(\d+)\s+\S+\s+\S+\s+\S+ -> \S+ \((\S+)\)} $line -> lineout cell]} {
        incr levels
        if {$levels > 0 && $lineout > $fanout} {
          set fanout $lineout
        }
        if {[regexp {^(FA|HA|MAJ)} $cell]} {
          incr adders
        }
      }
    }
    lappend rows [list $start $end $slack $levels $fanout $adders]
  }
  return $rows
}

proc strip_pin {name} {
  regsub {\$_[A-Z0-9_]+_/[A-Z]+$} $name "" name
  regsub {/[A-Za-z_]+$} $name "" name
  return $name
}

proc unit_of {name} {
  set name [strip_pin $name]
  if {[regexp {^(u_[A-Za-z0-9_]+)} $name -> unit]} {
    return $unit
  }
  return "(port)"
}

# SUMMARY
set results [read_text $reports/results.rpt]
set estimate [read_text $reports/estimate.rpt]
set estimate_slack none
foreach {match slack} [regexp -all -inline -line {^Path from .* slack (\S+)$} $estimate] {
  if {$estimate_slack eq "none" || $slack < $estimate_slack} {
    set estimate_slack $slack
  }
}
set latches [all_registers -level_sensitive -cells]
set raw_slack [result_value $results "worst slack"]

set removed_count 0
foreach line [split [read_text $reports/registers_removed.txt] "\n"] {
  if {[string match "#*" $line]} {
    continue
  }
  if {[lindex [split $line "\t"] 1] ni {"" kept}} {
    incr removed_count
  }
}

set lines {}
proc figure {label value} {
  upvar lines lines
  lappend lines [format "%-40s %s" $label $value]
}
lappend lines "Design $top, ASAP7 slow corner (SS, RVT), clock period [get_property [get_clocks clk] period] ps"
lappend lines ""
figure "Cells" [result_value $results cells]
figure "Registers" [result_value $results registers]
if {[llength $macros]} {
  figure "Area, cells and RAM macros (um2)" [result_value $results area]
} else {
  figure "Area, standard cells (um2)" [result_value $results area]
}
figure "RAM black boxes" [llength $boxes]
figure "RAM macros" [llength $macros]
figure "Latches" [llength $latches]
figure "Combinational loops" "none (a loop stops the run)"
figure "Register bits without a flip-flop" $removed_count
foreach {match kind count} [regexp -all -inline -line {^(\S+): (\d+) nets are over} [read_text $reports/design_rules.rpt]] {
  figure "Nets over $kind before repair" $count
}
lappend lines ""
figure "Worst setup slack, layout estimate (ps)" $estimate_slack
figure "Worst setup slack, unrepaired (ps)" $raw_slack
figure "Total negative slack, unrepaired (ps)" [result_value $results {total negative slack}]
lappend lines ""
lappend lines "The layout estimate counts wires, the clock tree and the buffers that repair will add."
lappend lines "The unrepaired figures time the netlist as written, with ideal clocks and fan-out wires."
lappend lines ""

lappend lines "WORST TEN ENDPOINTS, UNREPAIRED NETLIST"
lappend lines [format "%-8s %6s %6s %6s  %s" slack levels fanout adders "start -> end"]
foreach row [path_table [read_text $reports/paths.rpt]] {
  lassign $row start end slack levels fanout adders
  lappend lines [format "%8s %6d %6d %6d  %s -> %s" $slack $levels $fanout $adders [strip_pin $start] [strip_pin $end]]
}
lappend lines ""

lappend lines "LATEST PATHS OF THE LAYOUT ESTIMATE"
foreach {match from to slack} [regexp -all -inline -line {^Path from (\S+) to (\S+): .* slack (\S+)$} $estimate] {
  lappend lines [format "%8s  %s -> %s" $slack [strip_pin $from] [strip_pin $to]]
}
lappend lines ""

lappend lines "NEGATIVE ENDPOINTS BY UNIT, UNREPAIRED NETLIST"
array set unit_worst {}
array set unit_count {}
foreach {match end slack} [regexp -all -inline -line {^Endpoint (\S+), slack ([-\d.]+)} [read_text $reports/endpoints.rpt]] {
  if {$slack >= 0} {
    continue
  }
  set unit [unit_of $end]
  if {![info exists unit_worst($unit)] || $slack < $unit_worst($unit)} {
    set unit_worst($unit) $slack
  }
  incr unit_count($unit)
}
foreach unit [lsort [array names unit_worst]] {
  lappend lines [format "%-14s %6d endpoints, worst %s ps" $unit $unit_count($unit) $unit_worst($unit)]
}
if {![array size unit_worst]} {
  lappend lines "none"
}
lappend lines ""

lappend lines "RAM PINS"
lappend lines "Only the layout estimate times paths to and from RAM pins. It takes box outputs as"
lappend lines "valid at 0.4 of the period and inputs as due at 0.6, unless that would set the worst slack."

set channel [open $out_dir/summary.txt w]
puts $channel [join $lines "\n"]
close $channel

# RESULT
if {[llength $latches]} {
  puts "synthesis failed: [llength $latches] latches"
  exit 1
}
if {$estimate_slack eq "none" || $estimate_slack < 0} {
  puts "synthesis failed: the clock is missed by the layout estimate"
  exit 1
}
