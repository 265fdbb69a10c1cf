TOP_DEFAULT_SMALL_POOL_REUSE   := top_default
TOP_DEFAULT_SMALL_POOL_TOP     := mft_top
TOP_DEFAULT_SMALL_POOL_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_SMALL_POOL_MODE    := cpp
TOP_DEFAULT_SMALL_POOL_ARGS    := +test=small_pool +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_SMALL_POOL_TIMEOUT := 300
