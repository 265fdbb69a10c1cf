TOP_NORD_POWER_3_REUSE   := top_nord
TOP_NORD_POWER_3_TOP     := mft_top
TOP_NORD_POWER_3_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NORD_POWER_3_MODE    := cpp
TOP_NORD_POWER_3_ARGS    := +test=power_cuts +cuts=50 +seed=3 +map_cache=1 +hot_cold=1 +read_disturb=0
TOP_NORD_POWER_3_TIMEOUT := 1500
