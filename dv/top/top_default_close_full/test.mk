TOP_DEFAULT_CLOSE_FULL_REUSE   := top_default
TOP_DEFAULT_CLOSE_FULL_TOP     := mft_top
TOP_DEFAULT_CLOSE_FULL_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_CLOSE_FULL_MODE    := cpp
TOP_DEFAULT_CLOSE_FULL_ARGS    := +test=close_full +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_CLOSE_FULL_TIMEOUT := 300
