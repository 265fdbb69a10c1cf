TOP_DEFAULT_POWER_RESET_STALE_REUSE   := top_default
TOP_DEFAULT_POWER_RESET_STALE_TOP     := mft_top
TOP_DEFAULT_POWER_RESET_STALE_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_POWER_RESET_STALE_MODE    := cpp
TOP_DEFAULT_POWER_RESET_STALE_ARGS    := +test=power_reset_stale +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_POWER_RESET_STALE_TIMEOUT := 900
