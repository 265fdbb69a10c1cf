# The pending truncation flag is left unmatched, so its two copies may differ. The hint matches it
# outside AN_OFF, which is left only by FORMAT or a state load, and both clear the flag.

read_slang --ignore-assertions --top mft_journal_anchor @GOLD@/mft_pkg.sv @GOLD@/mft_place_pkg.sv @GOLD@/mft_journal_ckpt_pkg.sv @GOLD@/common/mft_ram_sp.sv @GOLD@/common/mft_ram_1r1w.sv @GOLD@/common/mft_ram_queue_sp.sv @GOLD@/common/mft_fifo.sv @GOLD@/common/mft_fifo_ram.sv @GOLD@/common/mft_rr_arb.sv @GOLD@/common/mft_prio_mux.sv @GOLD@/common/mft_fork.sv @GOLD@/common/mft_crc32c.sv @GOLD@/mft_journal_anchor_crc.sv @GOLD@/mft_journal_anchor_trunc.sv @GOLD@/mft_journal_anchor.sv @PROOFS@/m045_hint.sv
prep -flatten -top mft_journal_anchor
rename mft_journal_anchor gold
design -stash gold

read_slang --ignore-assertions --top mft_journal_anchor @GATE@/mft_pkg.sv @GATE@/mft_place_pkg.sv @GATE@/mft_journal_ckpt_pkg.sv @GATE@/common/mft_ram_sp.sv @GATE@/common/mft_ram_1r1w.sv @GATE@/common/mft_ram_queue_sp.sv @GATE@/common/mft_fifo.sv @GATE@/common/mft_fifo_ram.sv @GATE@/common/mft_rr_arb.sv @GATE@/common/mft_prio_mux.sv @GATE@/common/mft_fork.sv @GATE@/common/mft_crc32c.sv @GATE@/mft_journal_anchor_crc.sv @GATE@/mft_journal_anchor_trunc.sv @GATE@/mft_journal_anchor.sv @PROOFS@/m045_hint.sv
prep -flatten -top mft_journal_anchor
rename mft_journal_anchor gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
memory_map
opt_clean
async2sync

write_file unmatched <<END
trunc_pending_r
u_hint.i_value
END
equiv_make -blacklist unmatched gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
