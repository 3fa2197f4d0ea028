`verilator_config

// coverage is counted on the RTL only
coverage_off -file "dv/*"
