TOP_DEFAULT_GC_REUSE   := top_default
TOP_DEFAULT_GC_TOP     := mft_top
TOP_DEFAULT_GC_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_GC_MODE    := cpp
TOP_DEFAULT_GC_ARGS    := +test=gc_fill +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_GC_TIMEOUT := 1800
