TOP_NOCACHE_ERR_RANDOM_REUSE   := top_nocache
TOP_NOCACHE_ERR_RANDOM_TOP     := mft_top
TOP_NOCACHE_ERR_RANDOM_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NOCACHE_ERR_RANDOM_MODE    := cpp
TOP_NOCACHE_ERR_RANDOM_ARGS    := +test=err_random +seed=1 +map_cache=0 +hot_cold=1 +read_disturb=1
TOP_NOCACHE_ERR_RANDOM_TIMEOUT := 1500
