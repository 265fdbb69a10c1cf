TOP_NOCACHE_POWER_TRUNCATION_CUT_REUSE   := top_nocache
TOP_NOCACHE_POWER_TRUNCATION_CUT_TOP     := mft_top
TOP_NOCACHE_POWER_TRUNCATION_CUT_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NOCACHE_POWER_TRUNCATION_CUT_MODE    := cpp
TOP_NOCACHE_POWER_TRUNCATION_CUT_ARGS    := +test=power_truncation_cut +seed=1 +map_cache=0 +hot_cold=1 +read_disturb=1
TOP_NOCACHE_POWER_TRUNCATION_CUT_TIMEOUT := 1800
