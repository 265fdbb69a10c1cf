TOP_DEFAULT_WEAK_CKPT_COPIES_REUSE   := top_default
TOP_DEFAULT_WEAK_CKPT_COPIES_TOP     := mft_top
TOP_DEFAULT_WEAK_CKPT_COPIES_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_WEAK_CKPT_COPIES_MODE    := cpp
TOP_DEFAULT_WEAK_CKPT_COPIES_ARGS    := +test=weak_ckpt_copies +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_WEAK_CKPT_COPIES_TIMEOUT := 900
