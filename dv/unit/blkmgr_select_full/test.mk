BLKMGR_SELECT_FULL_TOP     := blkmgr_select_tb
BLKMGR_SELECT_FULL_FILES   := rtl/mft_pkg.sv -f rtl/common.f -f rtl/blkmgr.f dv/unit/blkmgr_select/blkmgr_select_model_pkg.sv dv/unit/blkmgr_select/blkmgr_select_tb.sv
BLKMGR_SELECT_FULL_ARGS    := +seed=2 +cycles=200000
BLKMGR_SELECT_FULL_SEED    := 2
BLKMGR_SELECT_FULL_MODE    := binary
BLKMGR_SELECT_FULL_TIMEOUT := 300
