`verilator_config

// the packages serve every unit, and this testbench reads only part of them
lint_off -rule UNUSEDPARAM -file "*rtl/mft_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/mft_journal_ckpt_pkg.sv"

// the models take whole records from the ports and compute addresses and counts in int and longint
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/rebuild_load/rebuild_load_tb.sv"
lint_off -rule WIDTHEXPAND -file "*dv/unit/rebuild_load/rebuild_load_tb.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/rebuild_load/rebuild_load_tb.sv"

// the model steps update their own books at once, in the order of the sampled handshakes
lint_off -rule BLKSEQ -file "*dv/unit/rebuild_load/rebuild_load_tb.sv"
