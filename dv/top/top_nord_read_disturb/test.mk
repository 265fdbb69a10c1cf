TOP_NORD_READ_DISTURB_REUSE   := top_nord
TOP_NORD_READ_DISTURB_TOP     := mft_top
TOP_NORD_READ_DISTURB_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NORD_READ_DISTURB_MODE    := cpp
TOP_NORD_READ_DISTURB_ARGS    := +test=wear_read_disturb +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=0
TOP_NORD_READ_DISTURB_TIMEOUT := 900
