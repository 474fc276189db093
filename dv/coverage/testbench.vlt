// Coverage of the testbench
`verilator_config

// Count only the design and the bound checkers. Counters in the testbench
// processes would add to their C++ and its compile time, and make coverage
// reads the points under rtl/ and the cover properties of dv/sva alone.
coverage_off -file "dv/*"
coverage_on -file "dv/sva/*"

// The model testbenches keep their own counters, because their tests run no
// RTL and a coverage file without a point fails the report.
coverage_on -file "dv/model/lr_model*_tb.sv"
