TOP_DEFAULT_WEAK_ANCHOR_ERASE_REUSE   := top_default
TOP_DEFAULT_WEAK_ANCHOR_ERASE_TOP     := mft_top
TOP_DEFAULT_WEAK_ANCHOR_ERASE_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_WEAK_ANCHOR_ERASE_MODE    := cpp
TOP_DEFAULT_WEAK_ANCHOR_ERASE_ARGS    := +test=weak_anchor_erase +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_WEAK_ANCHOR_ERASE_TIMEOUT := 300
