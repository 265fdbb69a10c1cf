TOP_DEFAULT_WEAR_REUSE   := top_default
TOP_DEFAULT_WEAR_TOP     := mft_top
TOP_DEFAULT_WEAR_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_WEAR_MODE    := cpp
TOP_DEFAULT_WEAR_ARGS    := +test=wear_level +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_WEAR_TIMEOUT := 900
