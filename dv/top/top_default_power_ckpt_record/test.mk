TOP_DEFAULT_POWER_CKPT_RECORD_REUSE   := top_default
TOP_DEFAULT_POWER_CKPT_RECORD_TOP     := mft_top
TOP_DEFAULT_POWER_CKPT_RECORD_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_POWER_CKPT_RECORD_MODE    := cpp
TOP_DEFAULT_POWER_CKPT_RECORD_ARGS    := +test=power_ckpt_record +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_POWER_CKPT_RECORD_TIMEOUT := 900
