TOP_NOCACHE_AXI_WR_REORDER_REUSE   := top_nocache
TOP_NOCACHE_AXI_WR_REORDER_TOP     := mft_top
TOP_NOCACHE_AXI_WR_REORDER_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NOCACHE_AXI_WR_REORDER_MODE    := cpp
TOP_NOCACHE_AXI_WR_REORDER_ARGS    := +test=axi_wr_reorder +seed=1 +map_cache=0 +hot_cold=1 +read_disturb=1
TOP_NOCACHE_AXI_WR_REORDER_TIMEOUT := 1800
