`verilator_config

// counters only in the rtl and the checkers, whose cover points are read
coverage_off -file "dv/tb/*"
coverage_off -file "dv/bfm/*"
coverage_off -file "dv/model/*"
