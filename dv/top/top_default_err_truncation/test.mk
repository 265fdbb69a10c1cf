TOP_DEFAULT_ERR_TRUNCATION_REUSE   := top_default
TOP_DEFAULT_ERR_TRUNCATION_TOP     := mft_top
TOP_DEFAULT_ERR_TRUNCATION_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_ERR_TRUNCATION_MODE    := cpp
TOP_DEFAULT_ERR_TRUNCATION_ARGS    := +test=err_erase_truncation +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_ERR_TRUNCATION_TIMEOUT := 900
