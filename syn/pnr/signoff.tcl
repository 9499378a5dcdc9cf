# SIGN-OFF REPORTS
# One file for each corner and check: the worst path in full, then the worst
# path to every endpoint that misses, from which the TNS is summed.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set report $::env(REPORTS_DIR)/6_signoff_${corner}_${check}.rpt
    report_checks -path_delay $delay -corner $corner -format full_clock_expanded \
      -fields {slew cap input net fanout} -digits 3 > $report
    report_checks -path_delay $delay -corner $corner -format end -digits 3 \
      -group_path_count 100000 -endpoint_path_count 1 -slack_max 0 >> $report
  }
}

# REGISTER TO REGISTER
# The worst setup path that neither starts nor ends at a port, apart from the
# port delays, which stand for the neighbouring units.
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -digits 3 \
    -from [all_registers -clock_pins] -to [all_registers -data_pins] \
    > $::env(REPORTS_DIR)/6_signoff_${corner}_internal.rpt
}

# ROUTING
# Signal and clock nets with two or more pins and no wire are open.
set open_nets 0
set routed_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  } else {
    incr routed_nets
  }
}
set routing [open $::env(REPORTS_DIR)/6_signoff_routing.rpt w]
puts $routing "routed_nets $routed_nets"
puts $routing "open_nets $open_nets"
close $routing

# PORTS
# Inputs and outputs without a delay are listed here and fail the run.
check_setup -verbose -no_input_delay -no_output_delay > $::env(REPORTS_DIR)/6_signoff_ports.rpt
