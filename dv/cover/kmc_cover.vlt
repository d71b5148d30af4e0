`verilator_config

// Only the RTL is measured
coverage_off -file "dv/*"
