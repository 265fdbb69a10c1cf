TOP_DEFAULT_POWER_RESET_HALF_WRITE_REUSE   := top_default
TOP_DEFAULT_POWER_RESET_HALF_WRITE_TOP     := mft_top
TOP_DEFAULT_POWER_RESET_HALF_WRITE_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_POWER_RESET_HALF_WRITE_MODE    := cpp
TOP_DEFAULT_POWER_RESET_HALF_WRITE_ARGS    := +test=power_reset_half_write +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_POWER_RESET_HALF_WRITE_TIMEOUT := 900
