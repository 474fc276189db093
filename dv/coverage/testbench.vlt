// Coverage of the testbench
`verilator_config

// Count only the design and the bound checkers. Counters in the testbench
// processes would add to their C++ and its compile time, and make coverage
// reads the points under rtl/ and the cover properties of dv/sva alone.
coverage_off -file "dv/*"
coverage_on -file "dv/sva/*"
