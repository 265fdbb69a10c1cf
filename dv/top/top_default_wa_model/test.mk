TOP_DEFAULT_WA_MODEL_REUSE   := top_default
TOP_DEFAULT_WA_MODEL_TOP     := mft_top
TOP_DEFAULT_WA_MODEL_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_WA_MODEL_MODE    := cpp
TOP_DEFAULT_WA_MODEL_ARGS    := +test=wa_model +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_WA_MODEL_TIMEOUT := 60
