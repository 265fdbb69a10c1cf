TOP_NOHOTCOLD_POWER_4_REUSE   := top_nohotcold
TOP_NOHOTCOLD_POWER_4_TOP     := mft_top
TOP_NOHOTCOLD_POWER_4_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NOHOTCOLD_POWER_4_MODE    := cpp
TOP_NOHOTCOLD_POWER_4_ARGS    := +test=power_cuts +cuts=50 +seed=4 +map_cache=1 +hot_cold=0 +read_disturb=1
TOP_NOHOTCOLD_POWER_4_TIMEOUT := 1500
