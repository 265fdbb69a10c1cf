TOP_DEFAULT_TRUNC_GROWN_BAD_REUSE   := top_default
TOP_DEFAULT_TRUNC_GROWN_BAD_TOP     := mft_top
TOP_DEFAULT_TRUNC_GROWN_BAD_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_TRUNC_GROWN_BAD_MODE    := cpp
TOP_DEFAULT_TRUNC_GROWN_BAD_ARGS    := +test=trunc_grown_bad +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_TRUNC_GROWN_BAD_TIMEOUT := 300
