TOP_DEFAULT_STAGE_FAIL_LOG_REUSE   := top_default
TOP_DEFAULT_STAGE_FAIL_LOG_TOP     := mft_top
TOP_DEFAULT_STAGE_FAIL_LOG_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_STAGE_FAIL_LOG_MODE    := cpp
TOP_DEFAULT_STAGE_FAIL_LOG_ARGS    := +test=port_stage_fail_log +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_STAGE_FAIL_LOG_TIMEOUT := 300
