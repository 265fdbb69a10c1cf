REBUILD_TOP     := rebuild_tb
REBUILD_FILES   := dv/unit/sched/waivers.vlt dv/unit/rebuild/waivers.vlt rtl/mft_pkg.sv rtl/mft_journal_ckpt_pkg.sv -f rtl/common.f rtl/mft_journal_anchor_crc.sv -f rtl/rebuild.f dv/unit/rebuild/rebuild_tb.sv
REBUILD_ARGS    := +seed=1
REBUILD_MODE    := binary
REBUILD_TIMEOUT := 60
