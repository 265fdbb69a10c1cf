TOP_NOCACHE_RECOUNT_SLVERR_REUSE   := top_nocache
TOP_NOCACHE_RECOUNT_SLVERR_TOP     := mft_top
TOP_NOCACHE_RECOUNT_SLVERR_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NOCACHE_RECOUNT_SLVERR_MODE    := cpp
TOP_NOCACHE_RECOUNT_SLVERR_ARGS    := +test=recount_slverr +seed=1 +map_cache=0 +hot_cold=1 +read_disturb=1
TOP_NOCACHE_RECOUNT_SLVERR_TIMEOUT := 300
