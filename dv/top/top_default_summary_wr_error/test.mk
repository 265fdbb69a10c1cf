TOP_DEFAULT_SUMMARY_WR_ERROR_REUSE   := top_default
TOP_DEFAULT_SUMMARY_WR_ERROR_TOP     := mft_top
TOP_DEFAULT_SUMMARY_WR_ERROR_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_SUMMARY_WR_ERROR_MODE    := cpp
TOP_DEFAULT_SUMMARY_WR_ERROR_ARGS    := +test=summary_wr_error +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_SUMMARY_WR_ERROR_TIMEOUT := 900
