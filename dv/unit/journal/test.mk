JOURNAL_TOP     := journal_tb
JOURNAL_FILES   := dv/unit/journal/waivers.vlt rtl/mft_pkg.sv -f rtl/common.f rtl/mft_place_pkg.sv -f rtl/journal_ckpt.f -f rtl/journal.f dv/unit/journal/journal_tb.sv
JOURNAL_ARGS    := +seed=1
JOURNAL_MODE    := binary
JOURNAL_TIMEOUT := 300
