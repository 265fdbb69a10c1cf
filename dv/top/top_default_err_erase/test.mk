TOP_DEFAULT_ERR_ERASE_REUSE   := top_default
TOP_DEFAULT_ERR_ERASE_TOP     := mft_top
TOP_DEFAULT_ERR_ERASE_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_ERR_ERASE_MODE    := cpp
TOP_DEFAULT_ERR_ERASE_ARGS    := +test=err_erase_gc,err_erase_format +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_ERR_ERASE_TIMEOUT := 900
