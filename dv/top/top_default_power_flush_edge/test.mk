TOP_DEFAULT_POWER_FLUSH_EDGE_REUSE   := top_default
TOP_DEFAULT_POWER_FLUSH_EDGE_TOP     := mft_top
TOP_DEFAULT_POWER_FLUSH_EDGE_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_POWER_FLUSH_EDGE_MODE    := cpp
TOP_DEFAULT_POWER_FLUSH_EDGE_ARGS    := +test=power_flush_edge +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_POWER_FLUSH_EDGE_TIMEOUT := 900
