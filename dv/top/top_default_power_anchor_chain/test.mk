TOP_DEFAULT_POWER_ANCHOR_CHAIN_REUSE   := top_default
TOP_DEFAULT_POWER_ANCHOR_CHAIN_TOP     := mft_top
TOP_DEFAULT_POWER_ANCHOR_CHAIN_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_POWER_ANCHOR_CHAIN_MODE    := cpp
TOP_DEFAULT_POWER_ANCHOR_CHAIN_ARGS    := +test=power_anchor_chain +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_POWER_ANCHOR_CHAIN_TIMEOUT := 1800
