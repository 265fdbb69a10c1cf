TOP_DEFAULT_WAIT_REUSE   := top_default
TOP_DEFAULT_WAIT_TOP     := mft_top
TOP_DEFAULT_WAIT_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_WAIT_MODE    := cpp
TOP_DEFAULT_WAIT_ARGS    := +test=place_wait +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_WAIT_TIMEOUT := 900
