BLKMGR_SELECT_ODD_TOP     := blkmgr_select_tb
BLKMGR_SELECT_ODD_FILES   := rtl/mft_pkg.sv -f rtl/common.f -f rtl/blkmgr.f dv/unit/blkmgr_select/blkmgr_select_model_pkg.sv dv/unit/blkmgr_select/blkmgr_select_tb.sv
BLKMGR_SELECT_ODD_VFLAGS  := -GLEAVES=45
BLKMGR_SELECT_ODD_ARGS    := +seed=3 +cycles=200000
BLKMGR_SELECT_ODD_SEED    := 3
BLKMGR_SELECT_ODD_MODE    := binary
BLKMGR_SELECT_ODD_TIMEOUT := 120
