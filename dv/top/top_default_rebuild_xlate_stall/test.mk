TOP_DEFAULT_REBUILD_XLATE_STALL_REUSE   := top_default
TOP_DEFAULT_REBUILD_XLATE_STALL_TOP     := mft_top
TOP_DEFAULT_REBUILD_XLATE_STALL_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_REBUILD_XLATE_STALL_MODE    := cpp
TOP_DEFAULT_REBUILD_XLATE_STALL_ARGS    := +test=rebuild_xlate_stall +seed=2 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_REBUILD_XLATE_STALL_TIMEOUT := 1800
