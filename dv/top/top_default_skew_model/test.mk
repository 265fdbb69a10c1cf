TOP_DEFAULT_SKEW_MODEL_REUSE   := top_default
TOP_DEFAULT_SKEW_MODEL_TOP     := mft_top
TOP_DEFAULT_SKEW_MODEL_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_SKEW_MODEL_MODE    := cpp
TOP_DEFAULT_SKEW_MODEL_ARGS    := +test=wa_model_skew +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_SKEW_MODEL_TIMEOUT := 60
