TOP_DEFAULT_FLUSH_META_REUSE   := top_default
TOP_DEFAULT_FLUSH_META_TOP     := mft_top
TOP_DEFAULT_FLUSH_META_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_FLUSH_META_MODE    := cpp
TOP_DEFAULT_FLUSH_META_ARGS    := +test=flush_meta +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_FLUSH_META_TIMEOUT := 900
