TOP_NOCACHE_GC_REUSE   := top_nocache
TOP_NOCACHE_GC_TOP     := mft_top
TOP_NOCACHE_GC_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NOCACHE_GC_MODE    := cpp
TOP_NOCACHE_GC_ARGS    := +test=gc_fill +seed=1 +map_cache=0 +hot_cold=1 +read_disturb=1
TOP_NOCACHE_GC_TIMEOUT := 1800
