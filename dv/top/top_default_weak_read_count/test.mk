TOP_DEFAULT_WEAK_READ_COUNT_REUSE   := top_default
TOP_DEFAULT_WEAK_READ_COUNT_TOP     := mft_top
TOP_DEFAULT_WEAK_READ_COUNT_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_WEAK_READ_COUNT_MODE    := cpp
TOP_DEFAULT_WEAK_READ_COUNT_ARGS    := +test=weak_read_count +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_WEAK_READ_COUNT_TIMEOUT := 600
