// Coverage scope of the testbenches

`verilator_config

// Measure the RTL only. The cover properties of the checkers still count,
// because coverage_off leaves user points in place.
coverage_off -file "dv/*"
