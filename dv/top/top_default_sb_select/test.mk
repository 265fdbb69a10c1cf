TOP_DEFAULT_SB_SELECT_REUSE   := top_default
TOP_DEFAULT_SB_SELECT_TOP     := mft_top
TOP_DEFAULT_SB_SELECT_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_SB_SELECT_MODE    := cpp
TOP_DEFAULT_SB_SELECT_ARGS    := +test=port_sb_select +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_SB_SELECT_TIMEOUT := 300
