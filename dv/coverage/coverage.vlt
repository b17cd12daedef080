`verilator_config

// Testbench code is not counted, which also keeps the coverage builds small
coverage_off -file "dv/tb/*"
coverage_off -file "dv/model/*"
coverage_off -file "dv/bfm/*"
coverage_off -file "dv/checkers/*"
coverage_off -file "dv/models/*"
