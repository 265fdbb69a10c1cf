TOP_DEFAULT_LOSS_ANCHOR_REUSE   := top_default
TOP_DEFAULT_LOSS_ANCHOR_TOP     := mft_top
TOP_DEFAULT_LOSS_ANCHOR_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_LOSS_ANCHOR_MODE    := cpp
TOP_DEFAULT_LOSS_ANCHOR_ARGS    := +test=loss_anchor +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_LOSS_ANCHOR_TIMEOUT := 1200
