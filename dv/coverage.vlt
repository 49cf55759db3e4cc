// Coverage scope of the testbenches

`verilator_config

// Keep testbench, model and checker code out of line and toggle coverage,
// because its counters made the system testbench too large to compile. Cover
// properties in these files still count as user points.
coverage_off -file "dv/*"
