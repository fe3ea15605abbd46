`verilator_config
// Count lines and branches of the RTL only; cover points in testbench files stay on
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
