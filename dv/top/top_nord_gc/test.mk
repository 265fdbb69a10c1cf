TOP_NORD_GC_REUSE   := top_nord
TOP_NORD_GC_TOP     := mft_top
TOP_NORD_GC_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NORD_GC_MODE    := cpp
TOP_NORD_GC_ARGS    := +test=gc_fill +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=0
TOP_NORD_GC_TIMEOUT := 1800
