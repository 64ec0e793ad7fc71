`verilator_config

// the testbench is not measured, only rtl/
coverage_off -file "*dv/tb/*"
