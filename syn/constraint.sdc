set clk_period 2080
set clk_port [get_ports clk]

create_clock -name clk -period $clk_period $clk_port

source [file join [file dirname $::env(SDC_FILE)] port_delays.tcl]
set_port_delays
