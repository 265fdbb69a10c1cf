`verilator_config

// the package serves every unit, and one unit's testbench reads only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/mft_pkg.sv"

// the models keep whole records and read only the fields they check
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/blkmgr/blkmgr_tb.sv"

// the models compute addresses and counts in int and compare them with narrower fields
lint_off -rule WIDTHEXPAND -file "*dv/unit/blkmgr/blkmgr_tb.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/blkmgr/blkmgr_tb.sv"

// the model steps update their own state at once
lint_off -rule BLKSEQ -file "*dv/unit/blkmgr/blkmgr_tb.sv"
