# Stock synthesis with our ABC area script in place of the flow's

# Yosys puts its -D delay target only into a script that names {D}, and only when the script
# is given inline. The flow's area script names none, so its map cuts depth with no limit and
# copies shared gates (an S-box maps to about twice its 128 gates). We therefore pass our
# script inline, with the flow's own -D from the period in constraint.sdc.
proc ime_inline_abc_script {path} {
  set steps {}
  set file [open $path r]
  foreach line [split [read $file] "\n"] {
    set line [string trim $line]
    if { $line eq "" || [string index $line 0] eq "#" } {
      continue
    }
    lappend steps [regsub -all {\s+} $line ","]
  }
  close $file
  return "+[join $steps ";"]"
}

# Read now, because the flow's preamble drops variables that are not its own
set ime_abc_area [ime_inline_abc_script $::env(IME_ABC_AREA_SCRIPT)]

proc ime_swap_abc_script {args} {
  if { $::env(ABC_AREA) } {
    set ::abc_script $::ime_abc_area
  }
}

trace add variable ::abc_script write ime_swap_abc_script

source $::env(SCRIPTS_DIR)/synth.tcl
