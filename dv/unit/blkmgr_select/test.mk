BLKMGR_SELECT_TOP     := blkmgr_select_tb
BLKMGR_SELECT_FILES   := rtl/mft_pkg.sv -f rtl/common.f -f rtl/blkmgr.f dv/unit/blkmgr_select/blkmgr_select_model_pkg.sv dv/unit/blkmgr_select/blkmgr_select_tb.sv
BLKMGR_SELECT_VFLAGS  := -GLEAVES=64
BLKMGR_SELECT_ARGS    := +seed=1 +cycles=300000
BLKMGR_SELECT_MODE    := binary
BLKMGR_SELECT_TIMEOUT := 120
