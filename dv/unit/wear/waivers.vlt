`verilator_config

// the package serves every unit, and this testbench reads only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/mft_pkg.sv"

// the models keep whole records and read only the fields they check
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/wear/wear_tb.sv"

// the models compute keys, addresses and counts in int and compare them with narrower fields
lint_off -rule WIDTHEXPAND -file "*dv/unit/wear/wear_tb.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/wear/wear_tb.sv"

// the model step updates its own state at once and drives the design with nonblocking writes
lint_off -rule BLKSEQ -file "*dv/unit/wear/wear_tb.sv"

// the block manager and collector models share the superblock state, one step each per cycle
lint_off -rule MULTIDRIVENPROC -file "*dv/unit/wear/wear_tb.sv"
