TOP_DEFAULT_POWER_CKPT_START_REUSE   := top_default
TOP_DEFAULT_POWER_CKPT_START_TOP     := mft_top
TOP_DEFAULT_POWER_CKPT_START_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_POWER_CKPT_START_MODE    := cpp
TOP_DEFAULT_POWER_CKPT_START_ARGS    := +test=power_ckpt_start +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_POWER_CKPT_START_TIMEOUT := 900
