`verilator_config

// the packages serve every unit, and this testbench reads only part of them
lint_off -rule UNUSEDPARAM -file "*rtl/mft_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/mft_place_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*dv/unit/gc/gc_tb.sv"

// the models keep whole records and read only the fields they check
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/gc/gc_tb.sv"

// the models compute addresses and counts in int and compare them with narrower fields
lint_off -rule WIDTHEXPAND -file "*dv/unit/gc/gc_tb.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/gc/gc_tb.sv"

// the model step updates its own state at once and drives the design with nonblocking writes
lint_off -rule BLKSEQ -file "*dv/unit/gc/gc_tb.sv"
