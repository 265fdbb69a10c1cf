TOP_DEFAULT_ERR_PROGRAM_REUSE   := top_default
TOP_DEFAULT_ERR_PROGRAM_TOP     := mft_top
TOP_DEFAULT_ERR_PROGRAM_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_DEFAULT_ERR_PROGRAM_MODE    := cpp
TOP_DEFAULT_ERR_PROGRAM_ARGS    := +test=err_program_ack,err_program_flush +seed=1 +map_cache=1 +hot_cold=1 +read_disturb=1
TOP_DEFAULT_ERR_PROGRAM_TIMEOUT := 900
