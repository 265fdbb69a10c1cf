TOP_NOCACHE_COMMIT_DECERR_REUSE   := top_nocache
TOP_NOCACHE_COMMIT_DECERR_TOP     := mft_top
TOP_NOCACHE_COMMIT_DECERR_FILES   := -f rtl/mft.f $(wildcard dv/top/harness/*.cpp)
TOP_NOCACHE_COMMIT_DECERR_MODE    := cpp
TOP_NOCACHE_COMMIT_DECERR_ARGS    := +test=port_commit_decerr +seed=1 +map_cache=0 +hot_cold=1 +read_disturb=1
TOP_NOCACHE_COMMIT_DECERR_TIMEOUT := 300
