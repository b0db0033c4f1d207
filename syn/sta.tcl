source $::env(SCRIPTS_DIR)/load.tcl
source_env_var_if_exists PLATFORM_TCL
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}

# Blocks synthesized on their own (SYNTH_BLACKBOXES) come in as the timing
# model and pin outline written by their own runs. Their register-to-register
# paths are timed there, and every path that crosses their ports is timed here.
# The model is of the slow corner and stands in at every corner, so only the
# slow-corner figures of this report hold.
set block_sizes {}
set block_outline_um2 1.0
foreach block_dir [env_var_or_empty SYN_BLOCK_DIRS] {
  set block [file tail [file dirname $block_dir]]
  read_lef $block_dir/$block.lef
  foreach corner $::env(CORNERS) {
    read_liberty -corner $corner $block_dir/${block}_WC.lib
  }
  set block_report [string map {/results/ /reports/} $block_dir]/synth_sta.rpt
  set text [exec cat $block_report]
  if { ![regexp -line {^cells (\d+)$} $text -> block_cells]
       || ![regexp -line {^area_um2 (\S+)$} $text -> block_area] } {
    error "no cell count or area in $block_report"
  }
  dict set block_sizes $block [list $block_cells $block_area]
}

# A flat run links the blocks in as their own netlists instead, so the slow
# input transitions at their ports are charged inside them.
foreach netlist [env_var_or_empty SYN_BLOCK_NETLISTS] {
  read_verilog $netlist
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl

set report_file $::env(REPORTS_DIR)/synth_sta.rpt
set paths_file $::env(REPORTS_DIR)/synth_paths.rpt
set path_count 50000

# RESET
# Paths from rst_n are timed like every other input and count in the worst
# slack. Their own worst slack is listed as well, and a design with rst_n but
# no timed path from it reports the figure as missing.
set reset_slack none
set reset_ports [get_ports -quiet rst_n]
if { [llength $reset_ports] > 0 } {
  set reset_slack missing
  set reset_paths [find_timing_paths -from $reset_ports -path_delay max -corner WC]
  if { [llength $reset_paths] > 0 } {
    set reset_slack [format %.1f [get_property [lindex $reset_paths 0] slack]]
  }
}

# BLOCK MODEL
# A block that is linked into larger runs leaves a slow-corner model of its
# ports and a pin outline for the linker.
if { [lsearch -exact [env_var_or_empty SYN_MODEL_BLOCKS] $::env(DESIGN_NAME)] >= 0 } {
  set block $::env(DESIGN_NAME)
  write_timing_model -scene WC -library_name ${block}_WC -cell_name $block \
    $::env(RESULTS_DIR)/${block}_WC.lib

  set lef [open $::env(RESULTS_DIR)/$block.lef w]
  puts $lef "VERSION 5.8 ;\nBUSBITCHARS \"\[\]\" ;\nDIVIDERCHAR \"/\" ;\n"
  puts $lef "MACRO $block\n  CLASS BLOCK ;\n  ORIGIN 0 0 ;\n  SIZE 1 BY 1 ;"
  foreach port [get_ports *] {
    set name [get_full_name $port]
    puts $lef "  PIN $name\n    DIRECTION [string toupper [get_property $port direction]] ;"
    puts $lef "    USE SIGNAL ;\n    PORT\n      LAYER M4 ;\n        RECT 0 0 0.024 0.024 ;"
    puts $lef "    END\n  END $name"
  }
  puts $lef "END $block\n\nEND LIBRARY"
  close $lef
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
# A block instance counts with the cells and area of its own netlist.
set cells [llength [get_cells -hierarchical *]]
set area [expr { [rsz::design_area] * 1e12 }]
dict for {block size} $block_sizes {
  set instances [llength [get_cells -quiet -hierarchical -filter "ref_name == $block" *]]
  set cells [expr { $cells + $instances * ([lindex $size 0] - 1) }]
  set area [expr { $area + $instances * ([lindex $size 1] - $block_outline_um2) }]
}
set out [open $report_file w]
puts $out "design $::env(DESIGN_NAME) ($::env(DESIGN_NICKNAME))"
puts $out "cells $cells"
puts $out [format "area_um2 %.1f" $area]
puts $out [format "wns_ps %.1f" [worst_slack -corner WC -max]]
puts $out [format "tns_ps %.1f" [total_negative_slack -corner WC -max]]
puts $out "reset_slack_ps $reset_slack"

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

# LINK
# A run that puts both ends of a link between units under one top names the
# top-level instances of each end in SYN_LINK_SIDES (two name prefixes). The
# worst path from the registers and macros of each end to those of the other
# is listed, and a run whose ends have no such path fails.
set link_sides [env_var_or_empty SYN_LINK_SIDES]
if { [llength $link_sides] > 0 } {
  if { [llength $link_sides] != 2 } {
    error "SYN_LINK_SIDES needs two instance prefixes, not '$link_sides'"
  }
  set side_cells [dict create]
  foreach side $link_sides {
    dict set side_cells $side {}
  }
  foreach cell [all_registers -cells] {
    set name [get_full_name $cell]
    foreach side $link_sides {
      if { [string first $side $name] == 0 } {
        dict lappend side_cells $side $cell
      }
    }
  }
  puts $out ""
  puts $out "link paths"
  foreach {from to} [list {*}$link_sides {*}[lreverse $link_sides]] {
    set link_paths [find_timing_paths -from [dict get $side_cells $from] -to [dict get $side_cells $to] \
      -path_delay max -corner WC -group_path_count 1]
    if { [llength $link_paths] == 0 } {
      error "no timed path from $from to $to"
    }
    puts $out "link_slack_ps $from $to [format %.1f [get_property [lindex $link_paths 0] slack]]"
    puts $out [path_line [lindex $link_paths 0]]
  }
}
close $out

report_checks -path_delay max -corner WC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout input_pin} -format full > $paths_file
