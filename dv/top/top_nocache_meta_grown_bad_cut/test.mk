TOP_NOCACHE_META_GROWN_BAD_CUT_REUSE   := top_nocache
TOP_NOCACHE_META_GROWN_BAD_CUT_TOP     := mft_top
TOP_NOCACHE_META_GROWN_BAD_CUT_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NOCACHE_META_GROWN_BAD_CUT_MODE    := cpp
TOP_NOCACHE_META_GROWN_BAD_CUT_ARGS    := +test=meta_grown_bad_cut +seed=1 +map_cache=0 +hot_cold=1 +read_disturb=1
TOP_NOCACHE_META_GROWN_BAD_CUT_TIMEOUT := 900
