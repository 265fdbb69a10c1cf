`verilator_config

// the package holds the constants of every unit, and this test elaborates only two of them
lint_off -rule UNUSEDPARAM -file "*/mft_pkg.sv"
