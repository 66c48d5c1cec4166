# Cell count and timing of one synthesized netlist, run by OpenROAD inside the stock flow

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set name $::env(SYN_NAME)
set out_dir $::env(SYN_REPORT_DIR)
set report_file "$out_dir/timing.rpt"
set path_count 10

proc section { file title } {
  set fh [open $file a]
  puts $fh "\n== $title"
  close $fh
}

proc line { file text } {
  set fh [open $file a]
  puts $fh $text
  close $fh
}

proc ps { seconds } {
  return [sta::format_time $seconds 1]
}

# Logic levels are the cell outputs after the launching flop or port
proc path_levels { path_end } {
  set outputs 0
  set from_cell 0
  set first 1
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    set is_port [expr { [get_property $pin is_port] }]
    if { $first } {
      set from_cell [expr { !$is_port }]
      set first 0
    }
    if { !$is_port && [get_property $pin direction] == "output" } {
      incr outputs
    }
  }
  return [expr { $outputs - $from_cell }]
}

file delete -force $report_file

# Cells, with SRAM macros counted apart
set cells 0
set flops 0
set macros 0
set macro_types [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master getType] == "BLOCK" } {
    incr macros
    dict incr macro_types [$master getName]
  } else {
    incr cells
    if { [string match "DFF*" [$master getName]] } {
      incr flops
    }
  }
}
section $report_file "cells"
line $report_file "standard cells $cells"
line $report_file "flip-flops $flops"
line $report_file "sram macros $macros"
dict for {type count} $macro_types {
  line $report_file "  $type $count"
}
report_cell_usage -file "$out_dir/cell_usage.json"

# Setup at the slow corner. Path ends are read out at once, because any later timing
# command frees them.
set setup_paths [find_timing_paths -path_delay max -scenes WC -sort_by_slack \
  -group_path_count $path_count -endpoint_path_count 1]
if { [llength $setup_paths] == 0 } {
  error "no constrained setup path at the slow corner"
}
set setup_rows {}
foreach path_end $setup_paths {
  lappend setup_rows [list [ps [$path_end slack]] [path_levels $path_end] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}
lassign [lindex $setup_rows 0] wns worst_levels

set register_paths [find_timing_paths -path_delay max -scenes WC -sort_by_slack \
  -from [all_registers] -to [all_registers]]
if { [llength $register_paths] == 0 } {
  set register_wns "none"
} else {
  set register_wns "[ps [[lindex $register_paths 0] slack]] ps"
}

set hold_paths [find_timing_paths -path_delay min -scenes BC -sort_by_slack]
if { [llength $hold_paths] == 0 } {
  error "no constrained hold path at the fast corner"
}
set hold_wns [ps [[lindex $hold_paths 0] slack]]

section $report_file "setup WC"
line $report_file "worst slack $wns ps"
line $report_file "logic levels $worst_levels"
line $report_file "worst register to register slack $register_wns"
line $report_file "violating endpoints (all corners) [sta::endpoint_violation_count max]"

section $report_file "paths WC"
line $report_file [format "%10s %6s  %-60s %s" "slack ps" "levels" "start" "end"]
foreach row $setup_rows {
  lassign $row slack levels start end
  line $report_file [format "%10s %6d  %-60s %s" $slack $levels $start $end]
}

# Hold at the fast corner, with ideal clocks before tree synthesis
section $report_file "hold BC"
line $report_file "worst slack $hold_wns ps"
line $report_file "violating endpoints (all corners) [sta::endpoint_violation_count min]"

section $report_file "worst path WC"
report_checks -path_delay max -scenes WC -format full_clock_expanded \
  -fields {fanout cap slew} -digits 1 >> $report_file

set fh [open "$out_dir/summary.txt" w]
puts $fh "$name cells $cells macros $macros wns_wc $wns ps levels $worst_levels hold_bc $hold_wns ps"
close $fh
