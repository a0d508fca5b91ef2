`verilator_config

// line and branch counters on the RTL only, cover points everywhere
coverage_off -file "dv/*"
