`verilator_config

// the package serves every unit, and one unit's testbench reads only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/mft_pkg.sv"

// the testbench keeps whole records and leaves outputs of no interest unread
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/errh/errh_tb.sv"

// the models compute addresses and counts in int and compare them with narrower fields
lint_off -rule WIDTHEXPAND -file "*dv/unit/errh/errh_tb.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/errh/errh_tb.sv"

// the model steps update their own state at once
lint_off -rule BLKSEQ -file "*dv/unit/errh/errh_tb.sv"
