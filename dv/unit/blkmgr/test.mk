BLKMGR_TOP     := blkmgr_tb
BLKMGR_FILES   := dv/unit/blkmgr/waivers.vlt rtl/mft_pkg.sv -f rtl/common.f -f rtl/blkmgr.f dv/unit/blkmgr/blkmgr_tb.sv
BLKMGR_ARGS    := +seed=1
BLKMGR_MODE    := binary
BLKMGR_TIMEOUT := 300
