JOURNAL_CKPT_TOP     := journal_ckpt_tb
JOURNAL_CKPT_FILES   := dv/unit/journal_ckpt/waivers.vlt rtl/mft_pkg.sv rtl/mft_journal_ckpt_pkg.sv -f rtl/common.f rtl/mft_journal_ckpt.sv dv/unit/journal_ckpt/journal_ckpt_tb.sv
JOURNAL_CKPT_ARGS    := +seed=1
JOURNAL_CKPT_MODE    := binary
JOURNAL_CKPT_TIMEOUT := 120
