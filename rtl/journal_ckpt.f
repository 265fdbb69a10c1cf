rtl/mft_journal_ckpt_pkg.sv
rtl/mft_journal_ckpt.sv
rtl/mft_journal_anchor_crc.sv
rtl/mft_journal_anchor_trunc.sv
rtl/mft_journal_anchor.sv
