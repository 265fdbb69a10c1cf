TOP_NOCACHE_REBUILD_XLATE_STALL_REUSE   := top_nocache
TOP_NOCACHE_REBUILD_XLATE_STALL_TOP     := mft_top
TOP_NOCACHE_REBUILD_XLATE_STALL_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NOCACHE_REBUILD_XLATE_STALL_MODE    := cpp
TOP_NOCACHE_REBUILD_XLATE_STALL_ARGS    := +test=rebuild_xlate_stall +seed=2 +map_cache=0 +hot_cold=1 +read_disturb=1
TOP_NOCACHE_REBUILD_XLATE_STALL_TIMEOUT := 1800
