TOP_DEFAULT_CUT_ANCHOR_MOVE_REUSE   := top_default
TOP_DEFAULT_CUT_ANCHOR_MOVE_TOP     := mft_top
TOP_DEFAULT_CUT_ANCHOR_MOVE_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_CUT_ANCHOR_MOVE_MODE    := cpp
TOP_DEFAULT_CUT_ANCHOR_MOVE_ARGS    := +test=cut_anchor_move +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_CUT_ANCHOR_MOVE_TIMEOUT := 600
