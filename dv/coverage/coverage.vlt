`verilator_config
// Testbench code stays uninstrumented. Cover properties are still counted.
coverage_off -file "dv/*"
