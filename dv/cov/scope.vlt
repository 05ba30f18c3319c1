`verilator_config
// Count lines and branches of the design alone; the figure never includes the testbenches
coverage_off -file "dv/*"
coverage_on -file "dv/cov/*"
