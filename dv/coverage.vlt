`verilator_config

// Measure the RTL only. Testbench, model and checker code would add points
// that the figures do not count, and makes the builds larger.
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"
