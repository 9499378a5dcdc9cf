# DESIGN
foreach file $liberty_files {
  read_liberty $file
}
read_verilog $netlist
link_design $top
read_sdc $sdc

# CLOCK TREE SLEW
# The netlist has no clock tree yet, so a unit clock drives thousands of clock
# pins from one gate and its slew comes out at tens of nanoseconds. The tool
# caps the activity of a pin at one transition per slew, which would count a
# unit clock at a tenth of its edges. The pins of the clock network are given
# the slew of a built clock tree instead (clock_slew, in ns).
proc clock_network_pins {clock_port} {
  set pins {}
  set nets [get_nets $clock_port]
  array set seen {}
  while {[llength $nets] > 0} {
    set net [lindex $nets 0]
    set nets [lrange $nets 1 end]
    set name [get_full_name $net]
    if {[info exists seen($name)]} {
      continue
    }
    set seen($name) 1
    foreach pin [get_pins -quiet -of_objects $net -filter "direction == input"] {
      lappend pins $pin
      set cell [get_cells -of_objects $pin]
      if {[regexp {^(sg13g2_(df|dl|sdf)|RM_)} [get_property $cell ref_name]]} {
        continue
      }
      foreach output [get_pins -of_objects $cell -filter "direction == output"] {
        lappend pins $output
        lappend nets [get_nets -of_objects $output]
      }
    }
  }
  return $pins
}

set clock_pins [clock_network_pins clk]
set_assigned_transition $clock_slew $clock_pins
puts "clock network: [llength $clock_pins] pins at $clock_slew ns"

# ACTIVITY
read_saif -scope $scope $saif
report_activity_annotation > $out/annotation.txt

# WHOLE DESIGN
report_power -digits 6 > $out/power.txt

# BY UNIT
# Cell names carry the path of the module that they came from (u_cost.u_lines.
# _123_), so the leaf cells are summed over the first group_depth levels of it.
proc cell_kind {ref} {
  if {[string match RM_* $ref]} {
    return macro
  }
  if {[regexp {^sg13g2_(df|dl|sdf)} $ref]} {
    return register
  }
  return logic
}

set scene [sta::cmd_scene]
array set sums {}
set groups {}
foreach inst [sta::network_leaf_instances] {
  set name [get_full_name $inst]
  set parts [split $name .]
  if {[llength $parts] == 1} {
    set keys {(top)}
  } else {
    set keys {}
    for {set depth 1} {$depth <= $group_depth && $depth < [llength $parts]} {incr depth} {
      lappend keys [join [lrange $parts 0 [expr {$depth - 1}]] .]
    }
  }
  lassign [sta::instance_power $inst $scene] internal switching leakage total
  set kind [cell_kind [get_property $inst ref_name]]
  foreach key $keys {
    if {![info exists sums($key,cells)]} {
      lappend groups $key
      foreach field {cells internal switching leakage total register logic macro} {
        set sums($key,$field) 0.0
      }
    }
    set sums($key,cells) [expr {$sums($key,cells) + 1}]
    set sums($key,internal) [expr {$sums($key,internal) + $internal}]
    set sums($key,switching) [expr {$sums($key,switching) + $switching}]
    set sums($key,leakage) [expr {$sums($key,leakage) + $leakage}]
    set sums($key,total) [expr {$sums($key,total) + $total}]
    set sums($key,$kind) [expr {$sums($key,$kind) + $total}]
  }
}

set table [open $out/units.txt w]
puts $table [format "%-48s %8s %12s %12s %12s %12s %12s %12s %12s" group cells internal_w \
  switching_w leakage_w total_w register_w logic_w macro_w]
foreach key [lsort $groups] {
  puts $table [format "%-48s %8d %12.6e %12.6e %12.6e %12.6e %12.6e %12.6e %12.6e" $key \
    [expr {int($sums($key,cells))}] $sums($key,internal) $sums($key,switching) \
    $sums($key,leakage) $sums($key,total) $sums($key,register) $sums($key,logic) \
    $sums($key,macro)]
}
close $table
