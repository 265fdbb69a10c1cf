TOP_NOCACHE_FORMAT_ERASE_LOST_REUSE   := top_nocache
TOP_NOCACHE_FORMAT_ERASE_LOST_TOP     := mft_top
TOP_NOCACHE_FORMAT_ERASE_LOST_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NOCACHE_FORMAT_ERASE_LOST_MODE    := cpp
TOP_NOCACHE_FORMAT_ERASE_LOST_ARGS    := +test=format_erase_lost +seed=1 +map_cache=0 +hot_cold=1 +read_disturb=1
TOP_NOCACHE_FORMAT_ERASE_LOST_TIMEOUT := 300
