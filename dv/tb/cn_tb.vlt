`verilator_config
// Line coverage is of the RTL only, and keeping the testbench out keeps the RTL's
// point numbering, so the coverage model recompiles only the testbench after a change.
coverage_off -file "*dv/tb/*"
