TOP_NOCACHE_CLOSE_FULL_REUSE   := top_nocache
TOP_NOCACHE_CLOSE_FULL_TOP     := mft_top
TOP_NOCACHE_CLOSE_FULL_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NOCACHE_CLOSE_FULL_MODE    := cpp
TOP_NOCACHE_CLOSE_FULL_ARGS    := +test=close_full +seed=1 +map_cache=0 +hot_cold=1 +read_disturb=1
TOP_NOCACHE_CLOSE_FULL_TIMEOUT := 300
