TOP_DEFAULT_POWER_QD1_REUSE   := top_default
TOP_DEFAULT_POWER_QD1_TOP     := mft_top
TOP_DEFAULT_POWER_QD1_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_POWER_QD1_MODE    := cpp
TOP_DEFAULT_POWER_QD1_ARGS    := +test=power_qd1 +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_POWER_QD1_TIMEOUT := 900
