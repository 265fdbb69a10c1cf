TOP_DEFAULT_POWER_CKPT_PAGES_REUSE   := top_default
TOP_DEFAULT_POWER_CKPT_PAGES_TOP     := mft_top
TOP_DEFAULT_POWER_CKPT_PAGES_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_POWER_CKPT_PAGES_MODE    := cpp
TOP_DEFAULT_POWER_CKPT_PAGES_ARGS    := +test=power_ckpt_pages +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_POWER_CKPT_PAGES_TIMEOUT := 900
