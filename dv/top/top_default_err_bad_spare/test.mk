TOP_DEFAULT_ERR_BAD_SPARE_REUSE   := top_default
TOP_DEFAULT_ERR_BAD_SPARE_TOP     := mft_top
TOP_DEFAULT_ERR_BAD_SPARE_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_ERR_BAD_SPARE_MODE    := cpp
TOP_DEFAULT_ERR_BAD_SPARE_ARGS    := +test=err_bad_spare +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_ERR_BAD_SPARE_TIMEOUT := 900
