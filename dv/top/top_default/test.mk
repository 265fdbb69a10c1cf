TOP_DEFAULT_TOP     := mft_top
TOP_DEFAULT_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_MODE    := cpp
TOP_DEFAULT_VFLAGS  := -GSCAN_ENTRIES=131072
TOP_DEFAULT_ARGS    := +test=registers,basic,errors,poison,random,drops,reset,xlate_rate +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_TIMEOUT := 900
