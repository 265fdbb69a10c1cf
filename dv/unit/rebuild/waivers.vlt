`verilator_config
// the checkpoint package is shared with the journal, whose units use the rest of it
lint_off -rule UNUSEDPARAM -file "*/mft_journal_ckpt_pkg.sv"
