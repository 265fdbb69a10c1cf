TOP_DEFAULT_CORNER_REUSE   := top_default
TOP_DEFAULT_CORNER_TOP     := mft_top
TOP_DEFAULT_CORNER_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_CORNER_MODE    := cpp
TOP_DEFAULT_CORNER_ARGS    := +test=gc_overwrite,gc_dealloc,gc_slow_die +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_CORNER_TIMEOUT := 1800
