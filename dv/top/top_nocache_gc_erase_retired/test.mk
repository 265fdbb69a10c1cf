TOP_NOCACHE_GC_ERASE_RETIRED_REUSE   := top_nocache
TOP_NOCACHE_GC_ERASE_RETIRED_TOP     := mft_top
TOP_NOCACHE_GC_ERASE_RETIRED_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NOCACHE_GC_ERASE_RETIRED_MODE    := cpp
TOP_NOCACHE_GC_ERASE_RETIRED_ARGS    := +test=gc_erase_retired +seed=1 +map_cache=0 +hot_cold=1 +read_disturb=1
TOP_NOCACHE_GC_ERASE_RETIRED_TIMEOUT := 300
