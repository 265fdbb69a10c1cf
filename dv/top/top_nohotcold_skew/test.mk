TOP_NOHOTCOLD_SKEW_REUSE   := top_nohotcold
TOP_NOHOTCOLD_SKEW_TOP     := mft_top
TOP_NOHOTCOLD_SKEW_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NOHOTCOLD_SKEW_MODE    := cpp
TOP_NOHOTCOLD_SKEW_ARGS    := +test=wa_skew +seed=1 +map_cache=1 +hot_cold=0 +read_disturb=1
TOP_NOHOTCOLD_SKEW_TIMEOUT := 1300
