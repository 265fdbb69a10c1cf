TOP_NOCACHE_SUMMARY_WR_ERROR_REUSE   := top_nocache
TOP_NOCACHE_SUMMARY_WR_ERROR_TOP     := mft_top
TOP_NOCACHE_SUMMARY_WR_ERROR_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NOCACHE_SUMMARY_WR_ERROR_MODE    := cpp
TOP_NOCACHE_SUMMARY_WR_ERROR_ARGS    := +test=summary_wr_error +seed=1 +map_cache=0 +hot_cold=1 +read_disturb=1
TOP_NOCACHE_SUMMARY_WR_ERROR_TIMEOUT := 900
