REBUILD_META_TOP     := rebuild_meta_tb
REBUILD_META_FILES   := dv/unit/rebuild_meta/waivers.vlt rtl/mft_pkg.sv rtl/mft_journal_ckpt_pkg.sv -f rtl/common.f rtl/mft_rebuild_meta.sv dv/unit/rebuild_meta/rebuild_meta_tb.sv
REBUILD_META_ARGS    := +seed=1
REBUILD_META_MODE    := binary
REBUILD_META_TIMEOUT := 300
