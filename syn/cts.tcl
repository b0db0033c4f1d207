source [file join [file dirname [info script]] port_delays.tcl]

# The flow repairs setup and hold straight after building the clock tree, so
# the port delays are referenced to the new tree ahead of that repair.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper { args } {
  reference_port_delays $::env(REPORTS_DIR)/cts_port_delays.rpt
  puts [exec cat $::env(REPORTS_DIR)/cts_port_delays.rpt]
  flow_repair_timing_helper {*}$args
}
