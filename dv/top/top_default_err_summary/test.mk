TOP_DEFAULT_ERR_SUMMARY_REUSE   := top_default
TOP_DEFAULT_ERR_SUMMARY_TOP     := mft_top
TOP_DEFAULT_ERR_SUMMARY_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_ERR_SUMMARY_MODE    := cpp
TOP_DEFAULT_ERR_SUMMARY_ARGS    := +test=err_program_summary +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_ERR_SUMMARY_TIMEOUT := 900
