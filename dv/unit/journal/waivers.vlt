`verilator_config

// the packages serve every unit, and one unit's testbench reads only part of them
lint_off -rule UNUSEDPARAM -file "*rtl/mft_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/mft_place_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/mft_journal_ckpt_pkg.sv"

// the testbench models keep whole records and read only the fields they check
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/journal/journal_tb.sv"

// the models count in int and compare with narrower fields
lint_off -rule WIDTHEXPAND -file "*dv/unit/journal/journal_tb.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/journal/journal_tb.sv"

// the model step updates its own state at once in the clocked block
lint_off -rule BLKSEQ -file "*dv/unit/journal/journal_tb.sv"
