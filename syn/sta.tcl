source $::env(SCRIPTS_DIR)/load.tcl
source_env_var_if_exists PLATFORM_TCL
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}

# Blocks synthesized on their own (SYNTH_BLACKBOXES) are linked in from their
# netlists, so the whole design is timed flat.
foreach netlist [concat [env_var_or_empty SYN_BLOCK_NETLISTS] $::env(RESULTS_DIR)/1_2_yosys.v] {
  read_verilog $netlist
}
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl

set report_file $::env(REPORTS_DIR)/synth_sta.rpt
set paths_file $::env(REPORTS_DIR)/synth_paths.rpt
set path_count 50000

# The reset is synchronous and timed like any other input. Its slack is listed
# apart because its net is only buffered in placement.
set reset_slack {}
set reset_ports [get_ports -quiet rst_n]
if { [llength $reset_ports] > 0 } {
  set reset_paths [find_timing_paths -from $reset_ports -path_delay max -corner WC]
  if { [llength $reset_paths] > 0 } {
    set reset_slack [get_property [lindex $reset_paths 0] slack]
  }
}

proc logic_depth { path_end } {
  set depth 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if { [get_property $pin is_port] } {
      continue
    }
    if { [get_property $pin direction] == "output" } {
      incr depth
    }
  }
  return [expr { $depth > 0 ? $depth - 1 : 0 }]
}

# SUMMARY
set cells [llength [get_cells -hierarchical *]]
set area [rsz::design_area]
set out [open $report_file w]
puts $out "design $::env(DESIGN_NAME) ($::env(DESIGN_NICKNAME))"
puts $out "cells $cells"
puts $out [format "area_um2 %.1f" [expr { $area * 1e12 }]]
puts $out [format "wns_ps %.1f" [worst_slack -corner WC -max]]
puts $out [format "tns_ps %.1f" [total_negative_slack -corner WC -max]]
if { $reset_slack != {} } {
  puts $out "reset_slack_ps [format %.1f $reset_slack]"
}

# WORST PATHS
# One line per endpoint: slack, cells between the launching and capturing
# registers, startpoint and endpoint. The first list is the worst endpoints of
# the design, the second the worst endpoint under every instance two levels down.
proc path_line { path_end } {
  return [format "%10.1f %6d  %s -> %s" [get_property $path_end slack] [logic_depth $path_end] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

set path_ends [find_timing_paths -path_delay max -corner WC -group_path_count $path_count \
  -endpoint_path_count 1 -sort_by_slack]
puts $out ""
puts $out [format "%10s %6s  %s" slack_ps depth "startpoint -> endpoint"]
foreach path_end [lrange $path_ends 0 24] {
  puts $out [path_line $path_end]
}

set blocks {}
foreach path_end $path_ends {
  set levels [lrange [split [get_full_name [get_property $path_end endpoint]] /] 0 end-2]
  set block [join [lrange $levels 0 1] /]
  if { ![dict exists $blocks $block] } {
    dict set blocks $block $path_end
  }
}
puts $out ""
puts $out "worst endpoint per block"
dict for {block path_end} $blocks {
  puts $out [path_line $path_end]
}
close $out

report_checks -path_delay max -corner WC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout input_pin} -format full > $paths_file
