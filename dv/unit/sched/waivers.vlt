`verilator_config
// the package serves every unit, and this test elaborates one of them
lint_off -rule UNUSEDPARAM -file "*/mft_pkg.sv"
