source $::env(SCRIPTS_DIR)/load.tcl

set final_odb $::env(RESULTS_DIR)/6_final.odb
set spef $::env(RESULTS_DIR)/6_final.spef
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set report_file $::env(REPORTS_DIR)/signoff.rpt

set out [open $report_file w]
set failures 0

# A build over the cell limit of detailed routing is signed off on its global
# routes (PNR_SIGNOFF_SCOPE=global). Any other build stopped after global
# routing (PNR_STAGE=grt) is timed and reported the same way, but it fails
# because nothing was detail-routed.
set global_scope [expr { [env_var_or_empty PNR_SIGNOFF_SCOPE] == "global" }]
if { !$global_scope && [file exists $final_odb] && [file exists $spef] } {
  load_design 6_final.odb 6_final.sdc
  read_spef $spef
  set routed 1
} elseif { [file exists $::env(RESULTS_DIR)/5_1_grt.odb] } {
  load_design 5_1_grt.odb 5_1_grt.sdc
  estimate_parasitics -global_routing
  if { $global_scope } {
    puts $out "global route sign-off, not detail-routed (over the cell limit)"
  } else {
    puts $out "global routing only, no detailed route"
    incr failures
  }
  set routed 0
} else {
  puts "FAIL signoff $::env(DESIGN_NICKNAME): no routed design"
  exit 1
}
set_propagated_clock [all_clocks]

# PORT DELAYS
# The references are taken again on the final clock tree.
source [file join [file dirname $::env(SDC_FILE)] port_delays.tcl]
set port_report $::env(REPORTS_DIR)/signoff_port_delays.rpt
reference_port_delays $port_report
puts $out [exec cat $port_report]

# Fill, tap and decap cells are left out of the count.
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  if { ![regexp {^(TAPCELL|FILLER|DECAP)} [[$inst getMaster] getName]] } {
    incr cells
  }
}
puts $out "cells $cells"

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -corner $corner -$delay]
    set tns [total_negative_slack -corner $corner -$delay]
    puts $out [format "%-3s %-5s worst %9.1f ps  tns %11.1f ps" $corner $check $slack $tns]
    if { $slack < 0 } {
      incr failures
    }
  }
}

# CONGESTION
# The last Total row of the global router's congestion table gives resource,
# demand, usage and the horizontal, vertical and total overflow.
if { !$routed } {
  set core_area [expr { [[[ord::get_db_block] getCoreArea] area] / pow([[ord::get_db_block] getDbUnitsPerMicron], 2) }]
  set placed_area [expr { [rsz::design_area] * 1e12 }]
  puts $out [format "utilization %.1f%% (%.1f of %.1f um2 of core)" [expr { 100.0 * $placed_area / $core_area }] \
    $placed_area $core_area]
  set grt_log $::env(LOG_DIR)/5_1_grt.log
  set total_row {}
  if { [file exists $grt_log] } {
    foreach line [split [exec cat $grt_log] "\n"] {
      if { [regexp {^Total\s+(\d+)\s+(\d+)\s+([0-9.]+)%\s+(\d+)\s*/\s*(\d+)\s*/\s*(\d+)} $line -> \
            resource demand usage over_h over_v over_total] } {
        set total_row [list $usage $over_h $over_v $over_total]
      }
    }
  }
  if { $total_row == {} } {
    puts $out "congestion report missing from $grt_log"
    incr failures
  } else {
    lassign $total_row usage over_h over_v over_total
    puts $out "routing usage $usage%, overflow $over_h horizontal / $over_v vertical / $over_total total"
    if { $over_total > 0 } {
      incr failures
    }
  }
}

# ROUTING
if { !$routed } {
  report_check_types -max_slew -max_capacitance -violators > $::env(REPORTS_DIR)/signoff_erc.rpt
  close $out
  puts [exec cat $report_file]
  if { $failures > 0 } {
    puts "FAIL signoff $::env(DESIGN_NICKNAME)"
    exit 1
  }
  puts "PASS signoff $::env(DESIGN_NICKNAME) (global route)"
  exit 0
}

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] != "SIGNAL" } {
    continue
  }
  set terminals [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $terminals > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $out "unrouted nets $unrouted"
if { $unrouted > 0 } {
  incr failures
}
if { [file exists $drc_file] } {
  set drc [llength [regexp -all -inline -line {^\s*violation type} [exec cat $drc_file]]]
  puts $out "route drc violations $drc"
  if { $drc > 0 } {
    incr failures
  }
} else {
  puts $out "route drc report missing"
  incr failures
}

report_check_types -max_slew -max_capacitance -violators > $::env(REPORTS_DIR)/signoff_erc.rpt
close $out
puts [exec cat $report_file]

if { $failures > 0 } {
  puts "FAIL signoff $::env(DESIGN_NICKNAME)"
  exit 1
}
puts "PASS signoff $::env(DESIGN_NICKNAME)"
