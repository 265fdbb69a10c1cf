TOP_DEFAULT_POWER_FORMAT_SPARES_REUSE   := top_default
TOP_DEFAULT_POWER_FORMAT_SPARES_TOP     := mft_top
TOP_DEFAULT_POWER_FORMAT_SPARES_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_POWER_FORMAT_SPARES_MODE    := cpp
TOP_DEFAULT_POWER_FORMAT_SPARES_ARGS    := +test=power_format_spares +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_POWER_FORMAT_SPARES_TIMEOUT := 1800
