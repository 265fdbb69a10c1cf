TOP_DEFAULT_POWER_DROP_RING_REUSE   := top_default
TOP_DEFAULT_POWER_DROP_RING_TOP     := mft_top
TOP_DEFAULT_POWER_DROP_RING_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_POWER_DROP_RING_MODE    := cpp
TOP_DEFAULT_POWER_DROP_RING_ARGS    := +test=power_drop_ring +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_POWER_DROP_RING_TIMEOUT := 900
