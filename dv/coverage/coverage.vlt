`verilator_config

// Coverage counts only the lines and branches of the RTL, so testbench, model and checker
// code is left uninstrumented. Cover properties in dv/ are still counted.
coverage_off -file "*dv/*"
