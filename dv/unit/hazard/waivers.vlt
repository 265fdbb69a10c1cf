`verilator_config

// the package serves every unit, and one unit's testbench reads only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/mft_pkg.sv"
