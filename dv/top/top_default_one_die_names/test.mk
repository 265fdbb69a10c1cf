TOP_DEFAULT_ONE_DIE_NAMES_REUSE   := top_default
TOP_DEFAULT_ONE_DIE_NAMES_TOP     := mft_top
TOP_DEFAULT_ONE_DIE_NAMES_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_ONE_DIE_NAMES_MODE    := cpp
TOP_DEFAULT_ONE_DIE_NAMES_ARGS    := +test=one_die_names +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_ONE_DIE_NAMES_TIMEOUT := 300
