# Synthesis script for gatesyn

# Read the key=value words
set settings [dict create dont_use {} reset {} threads 1 hierarchy across defines {}]
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    error "synth.tcl: expected key=value, got '$word'"
  }
  dict set settings $key $value
}
foreach key {top out sdc filelists libs} {
  if {![dict exists $settings $key] || [dict get $settings $key] eq ""} {
    error "synth.tcl: missing $key="
  }
}
set top [dict get $settings top]
set out [dict get $settings out]

# Expand the file lists; only plain paths and comments are expected
proc read_filelist {path} {
  set sources {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[string index $line 0] eq "-" || [string index $line 0] eq "+"} {
      error "synth.tcl: $path holds an option ($line), which this script does not take"
    }
    lappend sources $line
  }
  close $channel
  return $sources
}

set sources {}
foreach filelist [dict get $settings filelists] {
  set sources [concat $sources [read_filelist $filelist]]
}

# Libraries: standard cells first, because the first sets the time unit
puts "synth: [llength [dict get $settings libs]] libraries"
foreach lib [dict get $settings libs] {
  read_liberty $lib
}
if {[llength [dict get $settings dont_use]] > 0} {
  set_dont_use [dict get $settings dont_use]
}
set_thread_count [dict get $settings threads]

# Design and constraints
puts "synth: $top from [llength $sources] sources"
# Module borders: across lets logic move between units (smallest total), in_place keeps each
# unit's logic inside its own border (true per-unit figures), flat keeps none for the layout
switch -- [dict get $settings hierarchy] {
  across {set_keep_hierarchy -all -across}
  in_place {set_keep_hierarchy -all -in_place}
  flat {}
  default {error "synth.tcl: hierarchy= takes across, in_place or flat"}
}
set define_options {}
foreach define [dict get $settings defines] {
  lappend define_options -define $define
}
read_rtl -top $top {*}$define_options {*}$sources
if {[dict get $settings reset] ne ""} {
  set_reset_inputs [dict get $settings reset]
}

# Keep register polarity so the netlist can be proved equal to the RTL
set_design_rules -same_polarity
read_sdc [dict get $settings sdc]
file mkdir $out/stages
synthesize -stages $out/stages

report_results
write_netlist $out/$top.v

# List the worst endpoints, one line each with the start of its worst path
report_checks -path_count 200 -format end > $out/worst_endpoints.txt

# Count cells by instance, two levels down, and collect the macros
set instance_depth 2
set total 0
set per_instance [dict create]
set macros [dict create]
set sram_bits 0
foreach cell [get_cells -hierarchical *] {
  incr total
  set path [lrange [split [get_full_name $cell] /] 0 end-1]
  if {[llength $path] == 0} {
    dict incr per_instance "(top level)"
  }
  for {set depth 1} {$depth <= min([llength $path], $instance_depth)} {incr depth} {
    dict incr per_instance [join [lrange $path 0 [expr {$depth - 1}]] /]
  }
  if {[get_property $cell is_macro]} {
    set ref [get_property $cell ref_name]
    dict incr macros $ref
    if {![regexp {^fakeram7?_([0-9]+)x([0-9]+)$} $ref -> words bits]} {
      error "synth.tcl: macro $ref has no fakeram shape in its name"
    }
    incr sram_bits [expr {$words * $bits}]
  }
}
set macro_count 0
dict for {ref count} $macros {
  incr macro_count $count
}
set worst [worst_slack -max]
set total_negative [total_negative_slack -max]
set clock_period [get_property [get_clocks clk] period]

# Take the worst recovery slack of the asynchronous reset pins. gatesyn times recovery whatever
# the constraints say and leaves tied pins untimed, which read 1e30.
set recovery_pins 0
set recovery_worst 1e30
foreach pin [all_registers -async_pins] {
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    continue
  }
  incr recovery_pins
  set recovery_worst [expr {min($recovery_worst, $slack)}]
}
if {$recovery_pins == 0} {
  error "synth.tcl: no asynchronous reset pin is timed"
}

# Write the summary
set report [open $out/synth_report.txt w]
puts $report "Synthesis of $top at the ASAP7 slow corner, module borders [dict get $settings hierarchy]"
puts $report ""
puts $report [format "clock period (ps): %.1f" $clock_period]
puts $report [format "total cells: %d" $total]
puts $report [format "standard cells: %d" [expr {$total - $macro_count}]]
puts $report [format "SRAM macros: %d" $macro_count]
puts $report [format "SRAM (KiB): %.3f" [expr {$sram_bits / 8.0 / 1024.0}]]
puts $report [format "worst setup slack (ps): %.1f" $worst]
puts $report [format "total negative slack (ps): %.1f" $total_negative]
puts $report [format "worst recovery slack (ps): %.1f over %d reset pins" $recovery_worst $recovery_pins]
puts $report ""
puts $report "macros:"
dict for {ref count} $macros {
  puts $report [format "  %-24s %6d" $ref $count]
}
puts $report ""
puts $report "cells per instance:"
foreach instance [lsort [dict keys $per_instance]] {
  set indent [string repeat "  " [llength [split $instance /]]]
  puts $report [format "%-48s %8d" "$indent$instance" [dict get $per_instance $instance]]
}
close $report
puts "synth: wrote $out/synth_report.txt"
