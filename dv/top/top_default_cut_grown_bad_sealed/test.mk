TOP_DEFAULT_CUT_GROWN_BAD_SEALED_REUSE   := top_default
TOP_DEFAULT_CUT_GROWN_BAD_SEALED_TOP     := mft_top
TOP_DEFAULT_CUT_GROWN_BAD_SEALED_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_CUT_GROWN_BAD_SEALED_MODE    := cpp
TOP_DEFAULT_CUT_GROWN_BAD_SEALED_ARGS    := +test=cut_grown_bad_sealed +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_CUT_GROWN_BAD_SEALED_TIMEOUT := 600
