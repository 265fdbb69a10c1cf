TOP_DEFAULT_ERR_STRAYS_REUSE   := top_default
TOP_DEFAULT_ERR_STRAYS_TOP     := mft_top
TOP_DEFAULT_ERR_STRAYS_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_ERR_STRAYS_MODE    := cpp
TOP_DEFAULT_ERR_STRAYS_ARGS    := +test=err_strays +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_ERR_STRAYS_TIMEOUT := 600
