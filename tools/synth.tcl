# =============================================================================
# synth.tcl : gatesyn synthesis with timing reports
# =============================================================================
#
# gatesyn tools/synth.tcl top=T filelist=F out=DIR sdc=S threads=N
#   mem_max_bits=N libs={..} dont_use={..} params={NAME=VALUE ..}
#   defines={NAME ..}

foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    error "synth.tcl: bad argument '$word'"
  }
  set arg($key) $value
}
foreach key {top filelist out sdc threads mem_max_bits libs} {
  if {![info exists arg($key)]} { error "synth.tcl: $key= missing" }
}
foreach key {dont_use params defines} {
  if {![info exists arg($key)]} { set arg($key) {} }
}

# -----------------------------------------------------------------------------
# File list, nested lists followed
# -----------------------------------------------------------------------------

proc list_sources {path} {
  set sources {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    set words [regexp -inline -all {\S+} $line]
    if {[llength $words] == 0} { continue }
    switch -glob -- [lindex $words 0] {
      -f - -F { lappend sources {*}[list_sources [lindex $words 1]] }
      -* - +* { error "synth.tcl: option '[lindex $words 0]' in $path not handled" }
      default { lappend sources {*}$words }
    }
  }
  close $channel
  return $sources
}

# -----------------------------------------------------------------------------
# Libraries and settings
# -----------------------------------------------------------------------------

# The first library sets the time unit, so the macros come last
read_liberty {*}$arg(libs)
if {[llength $arg(dont_use)]} { set_dont_use $arg(dont_use) }

set_thread_count      $arg(threads)
set_memory_limit      $arg(mem_max_bits)
set_reset_inputs      rst_n
set_design_rules      -same_polarity

set rtl_options [list -top $arg(top)]
foreach name $arg(defines) { lappend rtl_options -define $name }
foreach pair $arg(params)  { lappend rtl_options -parameter $pair }
read_rtl {*}$rtl_options {*}[list_sources $arg(filelist)]
read_sdc $arg(sdc)

# -----------------------------------------------------------------------------
# Build and reports
# -----------------------------------------------------------------------------

synthesize

file mkdir $arg(out)
report_results                            > $arg(out)/results.txt
report_cell_usage                         > $arg(out)/stat.txt
report_estimate -path_count 4             > $arg(out)/estimate.txt
report_checks -group_path_count 1000000 -format end > $arg(out)/endpoints.txt
write_netlist $arg(out)/$arg(top).v
