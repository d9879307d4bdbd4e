# =============================================================================
# signoff_checks.tcl
# Routed nets and slack of each corner
# =============================================================================

set report_dir $::env(REPORTS_DIR)

# -----------------------------------------------------------------------------
# Routed nets
# -----------------------------------------------------------------------------

# Count signal and clock nets with a driver and a load, and those with wires
set nets   0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] ni {SIGNAL CLOCK}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  incr nets
  if {[$net getWire] ne "NULL"} { incr routed }
}

# Logic cells and macros, without fill, taps and other physical cells
set cells  0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  switch -glob -- [[$inst getMaster] getType] {
    CORE - CORE_TIEHIGH - CORE_TIELOW { incr cells }
    BLOCK* { incr macros }
  }
}

set channel [open $report_dir/signoff_nets.rpt w]
puts $channel "routed_nets $routed of $nets"
puts $channel "cells $cells macros $macros"
close $channel

# -----------------------------------------------------------------------------
# Setup and hold of each corner
# -----------------------------------------------------------------------------

# The worst path of each kind, then every violating endpoint for the totals
foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    set base $report_dir/signoff_${corner}_${kind}
    report_checks -corner $corner -path_delay $delay -format end \
      -group_path_count 1 > ${base}_worst.rpt
    report_checks -corner $corner -path_delay $delay -format end \
      -group_path_count 1000000 -slack_max 0 > ${base}_violators.rpt
  }
}
