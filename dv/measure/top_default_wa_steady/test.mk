TOP_DEFAULT_WA_STEADY_REUSE   := top_default
TOP_DEFAULT_WA_STEADY_TOP     := mft_top
TOP_DEFAULT_WA_STEADY_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_WA_STEADY_MODE    := cpp
TOP_DEFAULT_WA_STEADY_ARGS    := +test=wa_uniform_steady +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_WA_STEADY_TIMEOUT := 10800
