# OPTIONS
set opt [dict create -G {} -lib {} -dont_use {} -cell_paths 0 -keep_modules 0]
foreach {key value} $argv {
  switch -- $key {
    -G - -lib - -dont_use {dict lappend opt $key $value}
    -top - -out - -sdc - -f - -I - -threads - -lef - -cell_paths - -keep_modules - -stages {dict set opt $key $value}
    default {error "synth.tcl: unknown word $key"}
  }
}
foreach key {-top -out -sdc -f -I -threads -lef} {
  if {![dict exists $opt $key]} {error "synth.tcl: $key is missing"}
}
set out [dict get $opt -out]
file mkdir $out

# LIBRARIES AND SOURCES
set_thread_count [dict get $opt -threads]
read_liberty -dont_use [dict get $opt -dont_use] {*}[dict get $opt -lib]
read_lef -tech [dict get $opt -lef]
set_design_rules -same_polarity

# Cells are grouped by the module that they came from and named by its path,
# so that power can be summed unit by unit. Logic is still optimised over the
# module borders, and the netlist stays flat.
if {[dict get $opt -cell_paths]} {
  set_keep_hierarchy -all -across
}

# Every module keeps the ports of its text and nothing is optimised over its
# borders, so that each one can be proved against its own RTL.
if {[dict get $opt -keep_modules]} {
  set_keep_hierarchy -all -in_place
}

set list_file [open [dict get $opt -f]]
set sources [regexp -all -inline {\S+} [regsub -all -line {//.*$|#.*$} [read $list_file] {}]]
close $list_file
set rtl_words [list -top [dict get $opt -top] -include [dict get $opt -I] -ignore_assertions]
foreach assignment [dict get $opt -G] {lappend rtl_words -parameter $assignment}
read_rtl {*}$rtl_words {*}$sources

# BUILD
read_sdc [dict get $opt -sdc]
if {[dict exists $opt -stages]} {
  synthesize -stages [dict get $opt -stages]
} else {
  synthesize
}

# REPORTS
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 20 -digits 3 > $out/paths.txt
report_checks -path_count 20000 -format end -digits 3 > $out/endpoints.txt
report_cell_usage -flat > $out/cells.txt
report_memories > $out/memories.txt
if {[dict get $opt -cell_paths]} {
  write_netlist -flat -paths $out/netlist.v
} else {
  write_netlist $out/netlist.v
}

# SUMMARY
# Two slacks: the estimate that synthesis builds for (placed wires, clock tree,
# port buffers) and the plain timing of the netlist (ideal clocks, wires by
# fan-out), which is the more pessimistic of the two.
proc read_text {name} {
  set channel [open $name]
  set text [read $channel]
  close $channel
  return $text
}

set estimate_slack none
set estimate_path {- -}
foreach {line from to slack} [regexp -all -inline -line \
    {^Path from (\S+) to (\S+):.* slack (-?[0-9.]+)$} [read_text $out/estimate.txt]] {
  if {$estimate_slack eq "none" || $slack < $estimate_slack} {
    set estimate_slack $slack
    set estimate_path [list $from $to]
  }
}

set ideal_path {- -}
if {[regexp -line {^Endpoint (\S+), slack \S+\nStartpoint (\S+),} [read_text $out/paths.txt] \
    line to from]} {
  set ideal_path [list $from $to]
}

set cells [get_cells *]
set area 0.0
foreach cell $cells {set area [expr {$area + [get_property $cell area]}]}
set registers 0
foreach cell [all_registers -cells] {
  if {![get_property $cell is_macro]} {incr registers}
}
set macros [llength [get_cells * -filter {is_macro == true}]]

set summary [open $out/summary.txt w]
puts $summary "top [dict get $opt -top]"
puts $summary "parameters [join [dict get $opt -G] { }]"
puts $summary "cells [llength $cells]"
puts $summary "area_um2 [format %.0f $area]"
puts $summary "registers $registers"
puts $summary "macros $macros"
puts $summary "setup_slack_estimate_ns $estimate_slack"
puts $summary "estimate_path [join $estimate_path { }]"
puts $summary "setup_slack_ideal_ns [format %.3f [worst_slack -max]]"
puts $summary "ideal_path [join $ideal_path { }]"
close $summary
