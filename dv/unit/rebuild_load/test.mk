REBUILD_LOAD_TOP     := rebuild_load_tb
REBUILD_LOAD_FILES   := dv/unit/rebuild_load/waivers.vlt rtl/mft_pkg.sv rtl/mft_journal_ckpt_pkg.sv -f rtl/common.f rtl/mft_rebuild_load_place.sv rtl/mft_rebuild_load_slots.sv rtl/mft_rebuild_load_walk.sv rtl/mft_rebuild_load.sv dv/unit/rebuild_load/rebuild_load_tb.sv
REBUILD_LOAD_ARGS    := +seed=1
REBUILD_LOAD_MODE    := binary
REBUILD_LOAD_TIMEOUT := 300
