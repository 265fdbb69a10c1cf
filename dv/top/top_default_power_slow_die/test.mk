TOP_DEFAULT_POWER_SLOW_DIE_REUSE   := top_default
TOP_DEFAULT_POWER_SLOW_DIE_TOP     := mft_top
TOP_DEFAULT_POWER_SLOW_DIE_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_POWER_SLOW_DIE_MODE    := cpp
TOP_DEFAULT_POWER_SLOW_DIE_ARGS    := +test=power_slow_die +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_POWER_SLOW_DIE_TIMEOUT := 900
