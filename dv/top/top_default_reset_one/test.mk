TOP_DEFAULT_RESET_ONE_REUSE   := top_default
TOP_DEFAULT_RESET_ONE_TOP     := mft_top
TOP_DEFAULT_RESET_ONE_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_RESET_ONE_MODE    := cpp
TOP_DEFAULT_RESET_ONE_ARGS    := +test=port_reset_one +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_RESET_ONE_TIMEOUT := 300
TOP_DEFAULT_RESET_ONE_SEED    := 2
