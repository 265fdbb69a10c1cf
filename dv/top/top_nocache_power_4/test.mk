TOP_NOCACHE_POWER_4_REUSE   := top_nocache
TOP_NOCACHE_POWER_4_TOP     := mft_top
TOP_NOCACHE_POWER_4_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NOCACHE_POWER_4_MODE    := cpp
TOP_NOCACHE_POWER_4_ARGS    := +test=power_cuts +cuts=50 +seed=4 +map_cache=0 +hot_cold=1 +read_disturb=1
TOP_NOCACHE_POWER_4_TIMEOUT := 1500
