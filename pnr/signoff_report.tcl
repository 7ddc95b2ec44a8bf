# Sign-off figures of a routed unit

set report_path [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set report [open $report_path w]
set block [ord::get_db_block]
puts $report "design $::env(DESIGN_NAME)"

# Count logic cells and macros, leaving out taps and fill
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
}
puts $report "cells $cells"
puts $report "macros $macros"

# Measure the die
set units [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set die_width [expr {double([$die dx]) / $units}]
set die_height [expr {double([$die dy]) / $units}]
puts $report [format "die_um %.2f %.2f" $die_width $die_height]
puts $report [format "die_area_um2 %.1f" [expr {$die_width * $die_height}]]

# Find signal nets with pins but no wire
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
    puts "signoff: unrouted net [$net getName]"
  }
}
puts $report "signal_nets $signal_nets"
puts $report "unrouted_nets $unrouted_nets"

# Take the worst setup and hold slack of each corner
foreach corner $::env(CORNERS) {
  puts $report [format "setup_slack_ps %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "hold_slack_ps %s %.1f" $corner [worst_slack -min -corner $corner]]
}

# Take the recovery and removal slack of the release from rst_n
set reset_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  foreach {name delay} {reset_recovery_slack_ps max reset_removal_slack_ps min} {
    set ends [find_timing_paths -from [get_ports rst_n] -to $reset_pins -path_delay $delay \
      -corner $corner -group_path_count 1]
    if {[llength $ends] != 1} {
      error "signoff: no $delay path from rst_n at $corner"
    }
    puts $report [format "%s %s %s" $name $corner [sta::format_time [[lindex $ends 0] slack] 1]]
  }
}
close $report
puts "signoff: wrote $report_path"
