# Cell count and timing of one synthesized netlist, run by OpenROAD inside the stock flow

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set name $::env(SYN_NAME)
set out_dir $::env(SYN_REPORT_DIR)
set report_file "$out_dir/timing.rpt"
set path_count 10

source [file join [file dirname [info script]] report_procs.tcl]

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

# The unit of an instance is the first instance below the top wrapper's own instance,
# together with the generate blocks above it (g_level[3].u_level). Glue logic of the top
# counts as "top".
proc unit_of { name } {
  set parts [split [string map {"\\" ""} $name] "/."]
  set parts [lrange $parts 0 end-1]
  if { [llength $parts] > 0 && [string match "u_top*" [lindex $parts 0]] } {
    set parts [lrange $parts 1 end]
  }
  set unit {}
  foreach part $parts {
    lappend unit $part
    if { ![string match "g_*" $part] } {
      return [join $unit "."]
    }
  }
  return "top"
}

# Cells, with SRAM macros counted apart, in total and by unit
set cells 0
set flops 0
set macros 0
set macro_types [dict create]
set unit_cells [dict create]
set unit_flops [dict create]
set unit_macros [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set unit [unit_of [$inst getName]]
  if { ![dict exists $unit_cells $unit] } {
    dict set unit_cells $unit 0
    dict set unit_flops $unit 0
    dict set unit_macros $unit 0
  }
  if { [$master getType] == "BLOCK" } {
    incr macros
    dict incr macro_types [$master getName]
    dict incr unit_macros $unit
  } else {
    incr cells
    dict incr unit_cells $unit
    if { [string match "DFF*" [$master getName]] } {
      incr flops
      dict incr unit_flops $unit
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

# Largest units first. A flat netlist names its gates without their module, so only a run
# that keeps the hierarchy can be split by unit.
section $report_file "units"
set unit_fh [open "$out_dir/units.txt" w]
if { $::env(SYNTH_HIERARCHICAL) } {
  set unit_rows {}
  dict for {unit count} $unit_cells {
    lappend unit_rows [list $unit $count [dict get $unit_flops $unit] \
      [dict get $unit_macros $unit]]
  }
  set header [format "%-40s %10s %10s %7s" "unit" "cells" "flops" "macros"]
  line $report_file $header
  puts $unit_fh $header
  foreach row [lsort -integer -decreasing -index 1 $unit_rows] {
    lassign $row unit count unit_flop_count unit_macro_count
    set text [format "%-40s %10d %10d %7d" $unit $count $unit_flop_count $unit_macro_count]
    line $report_file $text
    puts $unit_fh $text
  }
} else {
  line $report_file "flat netlist, not split by unit"
  puts $unit_fh "flat netlist, not split by unit"
}
close $unit_fh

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

# Every failing setup endpoint at the slow corner, counted by the unit of its cell (a top
# port counts as "port"), with the worst of each unit. Hold endpoints are counted the same
# way at the fast corner, with the start of each unit's worst path, so that layout knows
# which launching cells its hold buffers go behind.
proc endpoint_unit { pin_name } {
  if { ![string match "*/*" $pin_name] } {
    return "port"
  }
  regsub {/[^/]+$} $pin_name "" inst_name
  return [unit_of "$inst_name/cell"]
}

proc endpoint_kind { path_end } {
  set pin [get_property $path_end endpoint]
  if { [get_property $pin is_port] } {
    return "port"
  }
  set master [get_property [get_cells -of_objects $pin] ref_name]
  if { [string match "fakeram*" $master] || [string match "fakeregfile*" $master] } {
    return "macro"
  }
  if { [string match "DFF*" $master] } {
    return "flop"
  }
  return "other"
}

proc unit_table { file paths } {
  set counts [dict create]
  set worst [dict create]
  set kinds [dict create]
  foreach path_end $paths {
    set end [get_full_name [get_property $path_end endpoint]]
    set unit [endpoint_unit $end]
    set slack [$path_end slack]
    dict incr counts $unit
    dict incr kinds "$unit [endpoint_kind $path_end]"
    if { ![dict exists $worst $unit] || $slack < [lindex [dict get $worst $unit] 0] } {
      dict set worst $unit [list $slack $end \
        [get_full_name [get_property $path_end startpoint]]]
    }
  }
  line $file [format "%-32s %9s %10s %7s %7s  %s" "unit" "endpoints" "worst ps" "flops" \
    "macros" "worst endpoint, from"]
  set rows {}
  dict for {unit count} $counts {
    lappend rows [list $unit $count]
  }
  foreach row [lsort -integer -decreasing -index 1 $rows] {
    lassign $row unit count
    lassign [dict get $worst $unit] slack end start
    set flop_count 0
    set macro_count 0
    if { [dict exists $kinds "$unit flop"] } { set flop_count [dict get $kinds "$unit flop"] }
    if { [dict exists $kinds "$unit macro"] } { set macro_count [dict get $kinds "$unit macro"] }
    line $file [format "%-32s %9d %10s %7d %7d  %s, from %s" $unit $count [ps $slack] \
      $flop_count $macro_count $end $start]
  }
  return $worst
}

set failing_setup [find_timing_paths -path_delay max -scenes WC -sort_by_slack \
  -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
section $report_file "failing setup endpoints by unit WC"
line $report_file "failing endpoints [llength $failing_setup]"
set setup_worst [unit_table $report_file $failing_setup]

set failing_hold [find_timing_paths -path_delay min -scenes BC -sort_by_slack \
  -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
section $report_file "failing hold endpoints by unit BC"
line $report_file "failing endpoints [llength $failing_hold]"
unit_table $report_file $failing_hold

section $report_file "worst path of each failing unit WC"
dict for {unit worst} $setup_worst {
  lassign $worst slack end start
  line $report_file "\n-- $unit"
  if { [string match "*/*" $end] } {
    set to [get_pins $end]
  } else {
    set to [get_ports $end]
  }
  report_checks -path_delay max -scenes WC -to $to -format full_clock_expanded \
    -fields {fanout cap slew} -digits 1 >> $report_file
}

section $report_file "worst path WC"
report_checks -path_delay max -scenes WC -format full_clock_expanded \
  -fields {fanout cap slew} -digits 1 >> $report_file

set fh [open "$out_dir/summary.txt" w]
puts $fh "$name cells $cells flops $flops macros $macros wns_wc $wns ps levels $worst_levels hold_bc $hold_wns ps"
close $fh
