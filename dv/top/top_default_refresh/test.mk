TOP_DEFAULT_REFRESH_REUSE   := top_default
TOP_DEFAULT_REFRESH_TOP     := mft_top
TOP_DEFAULT_REFRESH_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_REFRESH_MODE    := cpp
TOP_DEFAULT_REFRESH_ARGS    := +test=wear_refresh +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_REFRESH_TIMEOUT := 900
