TOP_DEFAULT_POWER_4_REUSE   := top_default
TOP_DEFAULT_POWER_4_TOP     := mft_top
TOP_DEFAULT_POWER_4_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_POWER_4_MODE    := cpp
TOP_DEFAULT_POWER_4_ARGS    := +test=power_cuts +cuts=50 +seed=4 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_POWER_4_TIMEOUT := 1500
