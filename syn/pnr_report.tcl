# Timing, routing and size of one routed unit, run by OpenROAD inside the stock flow

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# The reset tree exists now, so its recovery and removal checks are timed
set sta_recovery_removal_checks_enabled 1

set name $::env(SYN_NAME)
set out_dir $::env(PNR_REPORT_DIR)
set report_file "$out_dir/layout.rpt"
file delete -force $report_file

source [file join [file dirname [info script]] report_procs.tcl]

# Worst slack and violating endpoint count of one check kind at one corner. A corner with
# no constrained path of that kind is an error, because it means the constraints are lost.
proc worst { delay scene args } {
  set paths [find_timing_paths -path_delay $delay -scenes $scene -sort_by_slack \
    -group_path_count 1000000 -endpoint_path_count 1 {*}$args]
  if { [llength $paths] == 0 } {
    error "no constrained $delay path at $scene $args"
  }
  set failing 0
  foreach path_end $paths {
    if { [$path_end slack] < 0 } {
      incr failing
    }
  }
  return [list [ps [[lindex $paths 0] slack]] $failing]
}

# Size
set cells 0
set flops 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master getType] == "BLOCK" } {
    incr macros
  } elseif { [$master getType] == "CORE" } {
    incr cells
    if { [string match "DFF*" [$master getName]] } {
      incr flops
    }
  }
}
set die [[ord::get_db_block] getDieArea]
set die_x [expr { [$die dx] / double([[ord::get_db_block] getDbUnitsPerMicron]) }]
set die_y [expr { [$die dy] / double([[ord::get_db_block] getDbUnitsPerMicron]) }]
section $report_file "cells"
line $report_file "standard cells $cells (fill and tap cells not counted)"
line $report_file "flip-flops $flops"
line $report_file "sram macros $macros"
line $report_file [format "die %.1f um x %.1f um" $die_x $die_y]

# Data checks at both corners, then the reset pins' recovery and removal checks apart
set async_pins [all_registers -async_pins]
set results [dict create]
foreach {title delay scene} {"setup WC" max WC "setup BC" max BC "hold WC" min WC "hold BC" min BC} {
  lassign [worst $delay $scene] slack failing
  dict set results $title [list $slack $failing]
  section $report_file $title
  line $report_file "worst slack $slack ps"
  line $report_file "violating endpoints $failing"
}
foreach {title delay scene} {"recovery WC" max WC "removal BC" min BC} {
  section $report_file $title
  if { [llength $async_pins] == 0 } {
    error "no asynchronous reset pins found"
  }
  lassign [worst $delay $scene -to $async_pins] slack failing
  dict set results $title [list $slack $failing]
  line $report_file "worst slack $slack ps"
  line $report_file "violating endpoints $failing"
}

# Routing. A signal net with two or more pins and no wire is unrouted. The router's own
# violation report is read line by line, and a line it does not know stops the report.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] == "POWER" || [$net getSigType] == "GROUND" } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
set drc_file "$::env(REPORTS_DIR)/5_route_drc.rpt"
if { ![file exists $drc_file] } {
  error "router violation report $drc_file is missing"
}
set drc 0
set fh [open $drc_file r]
while { [gets $fh text] >= 0 } {
  if { [string match "violation type:*" [string trim $text]] } {
    incr drc
  }
}
close $fh
section $report_file "routing"
line $report_file "unrouted nets $unrouted"
line $report_file "router violations $drc"

# The constraints stand for the neighbour's clock tree by a fixed source latency on the
# port clock, so the real tree is reported beside it
section $report_file "clock latency"
foreach scene {WC BC} {
  line $report_file "-- $scene"
  report_clock_latency -clock clk -scenes $scene -digits 1 >> $report_file
}

section $report_file "worst setup path WC"
report_checks -path_delay max -scenes WC -format full_clock_expanded -fields {fanout cap slew} \
  -digits 1 >> $report_file
section $report_file "worst hold path BC"
report_checks -path_delay min -scenes BC -format full_clock_expanded -fields {fanout cap slew} \
  -digits 1 >> $report_file

set fh [open "$out_dir/summary.txt" w]
puts $fh [format "%s cells %d flops %d macros %d setup_wc %s setup_bc %s hold_wc %s hold_bc %s recovery_wc %s removal_bc %s unrouted %d drc %d" \
  $name $cells $flops $macros \
  [lindex [dict get $results "setup WC"] 0] [lindex [dict get $results "setup BC"] 0] \
  [lindex [dict get $results "hold WC"] 0] [lindex [dict get $results "hold BC"] 0] \
  [lindex [dict get $results "recovery WC"] 0] [lindex [dict get $results "removal BC"] 0] \
  $unrouted $drc]
close $fh
