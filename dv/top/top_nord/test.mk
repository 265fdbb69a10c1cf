TOP_NORD_TOP     := mft_top
TOP_NORD_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NORD_MODE    := cpp
TOP_NORD_VFLAGS  := -GREAD_DISTURB=0 -GSCAN_ENTRIES=131072
TOP_NORD_ARGS    := +test=registers,basic,errors,poison,random,drops,reset,xlate_rate +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=0
TOP_NORD_TIMEOUT := 900
