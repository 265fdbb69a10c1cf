TOP_DEFAULT_POWER_RELOC_OPEN_REUSE   := top_default
TOP_DEFAULT_POWER_RELOC_OPEN_TOP     := mft_top
TOP_DEFAULT_POWER_RELOC_OPEN_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_POWER_RELOC_OPEN_MODE    := cpp
TOP_DEFAULT_POWER_RELOC_OPEN_ARGS    := +test=power_reloc_open +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_POWER_RELOC_OPEN_TIMEOUT := 900
