`verilator_config

// Count the shipped RTL alone. The checkers and the macro simulation models
// are not shipped, and the testbench is not the design. Cover properties
// keep their counts, because these switches drop line and branch points only.
coverage_off -file "*/rtl/chk/*"
coverage_off -file "*/rtl/macros/*"
coverage_off -file "*/dv/*"
