TOP_DEFAULT_ERR_SPARES_REUSE   := top_default
TOP_DEFAULT_ERR_SPARES_TOP     := mft_top
TOP_DEFAULT_ERR_SPARES_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_ERR_SPARES_MODE    := cpp
TOP_DEFAULT_ERR_SPARES_ARGS    := +test=err_spares_out +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_ERR_SPARES_TIMEOUT := 900
