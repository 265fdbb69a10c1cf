TOP_DEFAULT_OOB_FAIL_REUSE   := top_default
TOP_DEFAULT_OOB_FAIL_TOP     := mft_top
TOP_DEFAULT_OOB_FAIL_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_OOB_FAIL_MODE    := cpp
TOP_DEFAULT_OOB_FAIL_ARGS    := +test=oob_fail +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_OOB_FAIL_TIMEOUT := 300
