TOP_NOHOTCOLD_TOP     := mft_top
TOP_NOHOTCOLD_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NOHOTCOLD_MODE    := cpp
TOP_NOHOTCOLD_VFLAGS  := -GHOT_COLD=0 -GSCAN_ENTRIES=131072
TOP_NOHOTCOLD_ARGS    := +test=registers,basic,errors,poison,random,drops,reset,xlate_rate +seed=1 +map_cache=1 +hot_cold=0 +read_disturb=1
TOP_NOHOTCOLD_TIMEOUT := 900
