`verilator_config
// Line and branch counts are for the RTL only; cover points in the testbench are kept
coverage_off -file "*/dv/*"
