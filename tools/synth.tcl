# gatesyn script for one top at the slow corner, called by the synth target
#
# Words are name=value: top, out (report folder), sdc, list (file list),
# libs (cell libraries, macros last), lef, dont_use, params, defines,
# flop_bits (largest array built from registers), threads, stages (folder of
# inner stages and reference for the equivalence checker, none if empty),
# keep (modules built once each and kept with their ports, none if empty).

array set setting {
  top dwd_top
  out .
  sdc {}
  list {}
  libs {}
  lef {}
  dont_use {}
  params {}
  defines {}
  flop_bits 4096
  threads 4
  stages {}
  keep {}
}
foreach word $argv {
  set split [string first = $word]
  if {$split < 1} {
    puts stderr "synth.tcl: expected name=value, got '$word'"
    exit 2
  }
  set setting([string range $word 0 [expr {$split - 1}]]) [string range $word [expr {$split + 1}] end]
}

# File list, paths relative to the list
proc read_file_list {list_file} {
  set base [file dirname $list_file]
  set sources {}
  set includes {}
  set handle [open $list_file r]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[regexp {^\+incdir\+(.*?)\+?$} $line -> folder]} {
      lappend includes [file join $base $folder]
    } else {
      lappend sources [file join $base $line]
    }
  }
  close $handle
  return [list $sources $includes]
}

# Libraries and settings
set_thread_count $setting(threads)
foreach lib $setting(libs) {
  read_liberty $lib
}
foreach lef $setting(lef) {
  read_lef $lef
}
if {[llength $setting(dont_use)] > 0} {
  set_dont_use $setting(dont_use)
}
set_design_rules -same_polarity
set_memory_limit $setting(flop_bits)

# Port delays count from the clock at the registers, as at ideal clocks
set_layout_estimate -figures {latency 0}

if {[llength $setting(keep)] > 0} {
  set_keep_hierarchy -ports {*}$setting(keep)
}

# Sources
lassign [read_file_list $setting(list)] sources includes
set rtl_options [list -top $setting(top)]
foreach folder $includes {
  lappend rtl_options -include $folder
}
foreach define $setting(defines) {
  lappend rtl_options -define $define
}
foreach param $setting(params) {
  lappend rtl_options -parameter $param
}
read_rtl {*}$rtl_options -ignore_assertions $sources

read_sdc $setting(sdc)
if {$setting(stages) ne ""} {
  synthesize -stages $setting(stages)
} else {
  synthesize
}

# Reference for the equivalence proof, from the same sources as the netlist
if {$setting(stages) ne ""} {
  file mkdir $setting(out)
  write_reference -findings $setting(out)/reference_findings.txt $setting(out)/reference.v
}

# Netlist and reports
set out $setting(out)
file mkdir $out
write_netlist $out/netlist.v
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_estimate > $out/estimate.txt
report_checks -path_count 20 > $out/paths.txt
report_checks -path_count 1000 -format end > $out/endpoints.txt

# Summary
proc read_text {path} {
  set handle [open $path r]
  set text [read $handle]
  close $handle
  return $text
}

set results [read_text $out/results.txt]
if {![regexp -line {^cells (\d+)} $results -> cells] ||
    ![regexp -line {^registers (\d+)} $results -> registers] ||
    ![regexp -line {^area ([0-9.]+)} $results -> area]} {
  puts stderr "synth.tcl: no cell, register or area figure in $out/results.txt"
  exit 2
}

# With kept modules the cell report lists each module, then the totals
set cell_text [read_text $out/cells.txt]
set hierarchy [string first "=== design hierarchy ===" $cell_text]
if {$hierarchy >= 0} {
  set cell_text [string range $cell_text $hierarchy end]
}
set macros 0
foreach {-> count} [regexp -all -inline -line {^\s*(\d+)\s+\S+\s+fake\S+$} $cell_text] {
  incr macros $count
}

set ideal_slack [worst_slack -max]
if {$ideal_slack eq "" || ![string is double -strict $ideal_slack]} {
  puts stderr "synth.tcl: no timed path, so no worst slack"
  exit 2
}

# The estimate buffers wide nets as layout repair will, so its slack is the
# one that counts. Ideal-clock timing of the bare netlist is printed beside it.
set estimate [read_text $out/estimate.txt]
set slack none
set worst_path {}
foreach {line path value} [regexp -all -inline -line {^Path from (.*): .*slack (-?[0-9.]+)$} $estimate] {
  if {$slack eq "none" || $value < $slack} {
    set slack $value
    set worst_path $path
  }
}
if {$slack eq "none"} {
  puts stderr "synth.tcl: no path in $out/estimate.txt"
  exit 2
}

# Figures for the summary table
set summary [open $out/summary.txt w]
puts $summary "top $setting(top)"
puts $summary "params $setting(params)"
puts $summary "cells $cells"
puts $summary "registers $registers"
puts $summary "macros $macros"
puts $summary "area_um2 $area"
puts $summary "setup_slack_ps $slack"
puts $summary "ideal_slack_ps $ideal_slack"
puts $summary "worst_path $worst_path"
close $summary

puts [format "synth %s: %d cells, %d registers, %d macros" $setting(top) $cells $registers $macros]
puts [format "synth %s: worst setup slack %.1f ps (%.1f ps at ideal clocks before repair)" \
  $setting(top) $slack $ideal_slack]
puts "synth $setting(top): worst path from $worst_path"
foreach {line name bits} [regexp -all -inline -line {^\S+ (\S+): .* = (\d+) bits} [read_text $out/memories.txt]] {
  if {$bits > 4096} {
    puts "synth $setting(top): $name holds $bits bits in registers"
  }
}

if {$slack < 0} {
  puts "synth $setting(top): FAILED, negative setup slack, paths in $out/estimate.txt"
  exit 1
}
