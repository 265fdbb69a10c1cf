TOP_DEFAULT_CUT_RESET_ANCHOR_REUSE   := top_default
TOP_DEFAULT_CUT_RESET_ANCHOR_TOP     := mft_top
TOP_DEFAULT_CUT_RESET_ANCHOR_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_CUT_RESET_ANCHOR_MODE    := cpp
TOP_DEFAULT_CUT_RESET_ANCHOR_ARGS    := +test=cut_reset_anchor,cut_reset_anchor_held +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_CUT_RESET_ANCHOR_TIMEOUT := 600
