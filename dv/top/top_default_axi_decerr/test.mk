TOP_DEFAULT_AXI_DECERR_REUSE   := top_default
TOP_DEFAULT_AXI_DECERR_TOP     := mft_top
TOP_DEFAULT_AXI_DECERR_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_AXI_DECERR_MODE    := cpp
TOP_DEFAULT_AXI_DECERR_ARGS    := +test=port_axi_decerr +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_AXI_DECERR_TIMEOUT := 300
