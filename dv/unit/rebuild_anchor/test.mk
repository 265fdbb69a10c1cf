REBUILD_ANCHOR_TOP     := rebuild_anchor_tb
REBUILD_ANCHOR_FILES   := dv/unit/sched/waivers.vlt rtl/mft_pkg.sv -f rtl/common.f rtl/mft_rebuild_anchor.sv dv/unit/rebuild_anchor/rebuild_anchor_tb.sv
REBUILD_ANCHOR_ARGS    := +seed=1
REBUILD_ANCHOR_MODE    := binary
REBUILD_ANCHOR_TIMEOUT := 120
