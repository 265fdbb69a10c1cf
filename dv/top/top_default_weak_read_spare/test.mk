TOP_DEFAULT_WEAK_READ_SPARE_REUSE   := top_default
TOP_DEFAULT_WEAK_READ_SPARE_TOP     := mft_top
TOP_DEFAULT_WEAK_READ_SPARE_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_WEAK_READ_SPARE_MODE    := cpp
TOP_DEFAULT_WEAK_READ_SPARE_ARGS    := +test=weak_read_spare +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_WEAK_READ_SPARE_TIMEOUT := 600
