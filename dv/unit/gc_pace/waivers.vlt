`verilator_config

// the package serves every unit, and this testbench reads only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/mft_pkg.sv"

// the model computes in longint and compares with narrower fields
lint_off -rule WIDTHEXPAND -file "*dv/unit/gc_pace/gc_pace_tb.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/gc_pace/gc_pace_tb.sv"

// the model step updates its own state at once and drives the design with nonblocking writes
lint_off -rule BLKSEQ -file "*dv/unit/gc_pace/gc_pace_tb.sv"
