TOP_DEFAULT_FORMAT_ERASE_LOST_REUSE   := top_default
TOP_DEFAULT_FORMAT_ERASE_LOST_TOP     := mft_top
TOP_DEFAULT_FORMAT_ERASE_LOST_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_FORMAT_ERASE_LOST_MODE    := cpp
TOP_DEFAULT_FORMAT_ERASE_LOST_ARGS    := +test=format_erase_lost +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_FORMAT_ERASE_LOST_TIMEOUT := 300
