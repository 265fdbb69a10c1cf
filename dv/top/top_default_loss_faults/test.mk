TOP_DEFAULT_LOSS_FAULTS_REUSE   := top_default
TOP_DEFAULT_LOSS_FAULTS_TOP     := mft_top
TOP_DEFAULT_LOSS_FAULTS_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_LOSS_FAULTS_MODE    := cpp
TOP_DEFAULT_LOSS_FAULTS_ARGS    := +test=loss_faults +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_LOSS_FAULTS_TIMEOUT := 1200
