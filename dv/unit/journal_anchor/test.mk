JOURNAL_ANCHOR_TOP     := journal_anchor_tb
JOURNAL_ANCHOR_FILES   := dv/unit/journal_anchor/waivers.vlt rtl/mft_pkg.sv rtl/mft_place_pkg.sv rtl/mft_journal_ckpt_pkg.sv -f rtl/common.f rtl/mft_journal_anchor_crc.sv rtl/mft_journal_anchor_trunc.sv rtl/mft_journal_anchor.sv dv/unit/journal_anchor/journal_anchor_tb.sv
JOURNAL_ANCHOR_ARGS    := +seed=1
JOURNAL_ANCHOR_MODE    := binary
JOURNAL_ANCHOR_TIMEOUT := 120
