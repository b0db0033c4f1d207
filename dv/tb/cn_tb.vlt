`verilator_config
// Line coverage is counted on the RTL only, so the testbench carries no points.
coverage_off -file "*dv/tb/*"
