TOP_DEFAULT_WA_REUSE   := top_default
TOP_DEFAULT_WA_TOP     := mft_top
TOP_DEFAULT_WA_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_WA_MODE    := cpp
TOP_DEFAULT_WA_ARGS    := +test=wa_uniform +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_WA_TIMEOUT := 700
