TOP_NOCACHE_TOP     := mft_top
TOP_NOCACHE_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NOCACHE_MODE    := cpp
TOP_NOCACHE_VFLAGS  := -GMAP_CACHE=0 -GSCAN_ENTRIES=131072
TOP_NOCACHE_ARGS    := +test=registers,basic,errors,random,drops,reset,xlate_rate +seed=1 +map_cache=0 +hot_cold=1 +read_disturb=1
TOP_NOCACHE_TIMEOUT := 900
