TOP_NOHOTCOLD_GC_REUSE   := top_nohotcold
TOP_NOHOTCOLD_GC_TOP     := mft_top
TOP_NOHOTCOLD_GC_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NOHOTCOLD_GC_MODE    := cpp
TOP_NOHOTCOLD_GC_ARGS    := +test=gc_fill +seed=1 +map_cache=1 +hot_cold=0 +read_disturb=1
TOP_NOHOTCOLD_GC_TIMEOUT := 1800
