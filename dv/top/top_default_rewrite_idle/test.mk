TOP_DEFAULT_REWRITE_IDLE_REUSE   := top_default
TOP_DEFAULT_REWRITE_IDLE_TOP     := mft_top
TOP_DEFAULT_REWRITE_IDLE_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_REWRITE_IDLE_MODE    := cpp
TOP_DEFAULT_REWRITE_IDLE_ARGS    := +test=port_rewrite_idle +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_REWRITE_IDLE_TIMEOUT := 300
