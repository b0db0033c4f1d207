set clk_period 2080
set clk_port [get_ports clk]

create_clock -name clk -period $clk_period $clk_port

# Every port of the instance or of a unit meets a register of the SoC or of a
# neighbouring unit over short wiring, so the far side is given a fifth of the
# period for its clock-to-output, wire and setup time, and a twentieth as the
# shortest such delay for hold.
set io_max [expr {0.20 * $clk_period}]
set io_min [expr {0.05 * $clk_period}]

# INPUTS
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $io_max $inputs
set_input_delay -clock clk -min $io_min $inputs

# OUTPUTS
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]
