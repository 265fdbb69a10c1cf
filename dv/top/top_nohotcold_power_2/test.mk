TOP_NOHOTCOLD_POWER_2_REUSE   := top_nohotcold
TOP_NOHOTCOLD_POWER_2_TOP     := mft_top
TOP_NOHOTCOLD_POWER_2_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NOHOTCOLD_POWER_2_MODE    := cpp
TOP_NOHOTCOLD_POWER_2_ARGS    := +test=power_cuts +cuts=50 +seed=2 +map_cache=1 +hot_cold=0 +read_disturb=1
TOP_NOHOTCOLD_POWER_2_TIMEOUT := 1500
