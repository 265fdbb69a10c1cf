TOP_DEFAULT_RECOUNT_SLVERR_REUSE   := top_default
TOP_DEFAULT_RECOUNT_SLVERR_TOP     := mft_top
TOP_DEFAULT_RECOUNT_SLVERR_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_RECOUNT_SLVERR_MODE    := cpp
TOP_DEFAULT_RECOUNT_SLVERR_ARGS    := +test=recount_slverr +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_RECOUNT_SLVERR_TIMEOUT := 300
