REBUILD_SEQ_TOP     := rebuild_seq_tb
REBUILD_SEQ_FILES   := dv/unit/xlate/xlate_waivers.vlt dv/unit/rebuild/waivers.vlt rtl/mft_pkg.sv rtl/mft_journal_ckpt_pkg.sv -f rtl/common.f rtl/mft_journal_anchor_crc.sv -f rtl/xlate.f -f rtl/rebuild.f dv/unit/rebuild_seq/rebuild_seq_tb.sv
REBUILD_SEQ_ARGS    := +seed=1
REBUILD_SEQ_MODE    := binary
REBUILD_SEQ_TIMEOUT := 600
