# Every port of the instance or of a unit meets a register of the SoC or of a
# neighbouring unit over short wiring, so the far side is given a fifth of the
# period for its clock-to-output, wire and setup time, and a twentieth as the
# shortest such delay for hold.
proc port_delay_budget {} {
  set period [get_property [get_clocks clk] period]
  return [list [expr {0.20 * $period}] [expr {0.05 * $period}]]
}

proc set_port_delays {} {
  lassign [port_delay_budget] io_max io_min

  # INPUTS
  set inputs [all_inputs -no_clocks]
  set_input_delay -clock clk -max $io_max $inputs
  set_input_delay -clock clk -min $io_min $inputs

  # OUTPUTS
  set_output_delay -clock clk -max $io_max [all_outputs]
  set_output_delay -clock clk -min $io_min [all_outputs]
}

# CLOCK ARRIVAL
# Late arrival of the rising clock at a register clock pin in one corner
proc clock_arrival { pin corner } {
  sta::redirect_string_begin
  report_arrival -scene $corner $pin
  set text [sta::redirect_string_end]
  if { ![regexp {\(clk \^\) r [-0-9.]+:([-0-9.]+)} $text -> arrival] } {
    error "no clock arrival at [get_full_name $pin] in $corner: $text"
  }
  return $arrival
}

proc register_clock_pins { pins } {
  set clock_pins {}
  foreach pin $pins {
    if { [get_property $pin is_port] } {
      continue
    }
    if { [get_property $pin is_register_clock] } {
      lappend clock_pins $pin
      continue
    }
    foreach clock_pin [get_pins -quiet -of_objects [get_cells -of_objects $pin] \
        -filter "is_register_clock == 1"] {
      lappend clock_pins $clock_pin
    }
  }
  return [lsort -unique $clock_pins]
}

# REFERENCED PORT DELAYS
# After clock tree synthesis the unit's registers receive the clock hundreds of
# picoseconds after the clock port, while the registers of the neighbouring
# unit on the far side of a port are clocked by the same balanced SoC tree.
# Each port delay is therefore referenced to the clock pin of a register that
# the port meets, so that every check across the port is at least as hard as
# with the neighbour clocked like any of those registers. An input takes the
# latest register it feeds and an output the earliest that drives it. Where
# another register lies further out in a second corner, the difference is
# added to the maximum delay, and the minimum delay is lowered by the spread
# to the register at the other extreme. Ports that meet no register keep the
# ideal clock at the port.
proc reference_port_delays { report_file } {
  lassign [port_delay_budget] io_max io_min
  set corners $::env(CORNERS)
  set first_corner [lindex $corners 0]
  array set arrival {}
  set referenced 0
  set unreferenced 0
  set worst_margin 0.0
  set worst_spread 0.0
  set reference_min {}
  set reference_max {}

  foreach direction {input output} {
    if { $direction == "input" } {
      set ports [all_inputs -no_clocks]
    } else {
      set ports [all_outputs]
    }
    foreach port $ports {
      if { $direction == "input" } {
        set clock_pins [register_clock_pins [get_fanout -from $port -endpoints_only -flat]]
      } else {
        set clock_pins [register_clock_pins [get_fanin -to $port -startpoints_only -flat]]
      }
      if { [llength $clock_pins] == 0 } {
        incr unreferenced
        continue
      }

      # Latest and earliest register of the port in each corner
      set late_pin {}
      set early_pin {}
      foreach corner $corners {
        set latest($corner) {}
        set earliest($corner) {}
      }
      foreach pin $clock_pins {
        foreach corner $corners {
          set key "[get_full_name $pin] $corner"
          if { ![info exists arrival($key)] } {
            set arrival($key) [clock_arrival $pin $corner]
          }
          set value $arrival($key)
          if { $latest($corner) == {} || $value > $latest($corner) } {
            set latest($corner) $value
            if { $corner == $first_corner } {
              set late_pin $pin
            }
          }
          if { $earliest($corner) == {} || $value < $earliest($corner) } {
            set earliest($corner) $value
            if { $corner == $first_corner } {
              set early_pin $pin
            }
          }
        }
      }

      # The tool keeps one reference pin a port, so both delays take that of
      # the maximum delay, and the minimum delay is lowered by the spread to
      # the register at the other extreme in the worst corner.
      if { $direction == "input" } {
        set pin $late_pin
      } else {
        set pin $early_pin
      }
      set max_margin 0.0
      set spread 0.0
      foreach corner $corners {
        set reference_arrival $arrival([get_full_name $pin] $corner)
        if { $direction == "input" } {
          set max_margin [expr {max($max_margin, $latest($corner) - $reference_arrival)}]
          set spread [expr {max($spread, $reference_arrival - $earliest($corner))}]
        } else {
          set max_margin [expr {max($max_margin, $reference_arrival - $earliest($corner))}]
          set spread [expr {max($spread, $latest($corner) - $reference_arrival)}]
        }
      }
      set worst_margin [expr {max($worst_margin, $max_margin)}]
      set worst_spread [expr {max($worst_spread, $spread)}]
      set first_arrival $arrival([get_full_name $pin] $first_corner)
      if { $reference_min == {} || $first_arrival < $reference_min } {
        set reference_min $first_arrival
      }
      if { $reference_max == {} || $first_arrival > $reference_max } {
        set reference_max $first_arrival
      }

      set_${direction}_delay -clock clk -max [expr {$io_max + $max_margin}] -reference_pin $pin $port
      set_${direction}_delay -clock clk -min [expr {$io_min - $spread}] -reference_pin $pin $port
      incr referenced
    }
  }

  if { $referenced == 0 } {
    error "no port meets a register clocked by clk"
  }
  set out [open $report_file w]
  puts $out "referenced ports $referenced"
  puts $out "ports meeting no register $unreferenced"
  puts $out [format "reference arrival %s %.1f to %.1f ps" $first_corner $reference_min $reference_max]
  puts $out [format "largest corner margin %.1f ps" $worst_margin]
  puts $out [format "largest register spread %.1f ps" $worst_spread]
  foreach corner $corners {
    sta::redirect_string_begin
    report_clock_latency -clocks clk -scenes $corner
    set text [sta::redirect_string_end]
    if { ![regexp {rise -> rise.*?\n\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency\n} $text -> low high] } {
      close $out
      error "no clock latency of clk in $corner: $text"
    }
    puts $out [format "clock latency %s %.1f to %.1f ps" $corner $low $high]
  }
  close $out
}
