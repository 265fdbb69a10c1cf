TOP_NORD_POWER_REUSE   := top_nord
TOP_NORD_POWER_TOP     := mft_top
TOP_NORD_POWER_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NORD_POWER_MODE    := cpp
TOP_NORD_POWER_ARGS    := +test=power_cuts +cuts=50 +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=0
TOP_NORD_POWER_TIMEOUT := 1500
