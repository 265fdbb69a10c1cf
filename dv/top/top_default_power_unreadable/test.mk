TOP_DEFAULT_POWER_UNREADABLE_REUSE   := top_default
TOP_DEFAULT_POWER_UNREADABLE_TOP     := mft_top
TOP_DEFAULT_POWER_UNREADABLE_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_POWER_UNREADABLE_MODE    := cpp
TOP_DEFAULT_POWER_UNREADABLE_ARGS    := +test=power_unreadable +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_POWER_UNREADABLE_TIMEOUT := 900
