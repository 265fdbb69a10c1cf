TOP_NOHOTCOLD_ERR_RANDOM_REUSE   := top_nohotcold
TOP_NOHOTCOLD_ERR_RANDOM_TOP     := mft_top
TOP_NOHOTCOLD_ERR_RANDOM_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NOHOTCOLD_ERR_RANDOM_MODE    := cpp
TOP_NOHOTCOLD_ERR_RANDOM_ARGS    := +test=err_random +seed=1 +map_cache=1 +hot_cold=0 +read_disturb=1
TOP_NOHOTCOLD_ERR_RANDOM_TIMEOUT := 1500
