TOP_NOCACHE_CUT_EMPTY_VICTIM_REUSE   := top_nocache
TOP_NOCACHE_CUT_EMPTY_VICTIM_TOP     := mft_top
TOP_NOCACHE_CUT_EMPTY_VICTIM_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NOCACHE_CUT_EMPTY_VICTIM_MODE    := cpp
TOP_NOCACHE_CUT_EMPTY_VICTIM_ARGS    := +test=cut_empty_victim +seed=1 +map_cache=0 +hot_cold=1 +read_disturb=1
TOP_NOCACHE_CUT_EMPTY_VICTIM_TIMEOUT := 600
