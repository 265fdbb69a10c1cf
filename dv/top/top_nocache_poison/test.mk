TOP_NOCACHE_POISON_REUSE   := top_nocache
TOP_NOCACHE_POISON_TOP     := mft_top
TOP_NOCACHE_POISON_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NOCACHE_POISON_MODE    := cpp
TOP_NOCACHE_POISON_ARGS    := +test=poison +seed=1 +map_cache=0 +hot_cold=1 +read_disturb=1
TOP_NOCACHE_POISON_TIMEOUT := 900
